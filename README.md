# Sandbag-QEC

Sandbag-QEC is a streaming union-find decoder for rotated surface-code
experiments, written in SystemVerilog. It decodes the X and Z bases of one
patch at one syndrome round per microsecond on a 480 MHz clock, on a pool of
identical engines with a duplicate checker, and releases every commit record
and logical-flip strobe `L` cycles after the closing beat of the last round it
depends on. Each experiment decodes either the phenomenological graph with
two class weights or the circuit-level graph with per-edge weights loaded at
run time.

```
 s_axis_syn ─> ingest ─> round buffer (X ring, Z ring) ───────┐ defect streams
                 │ round events      weight table (X, Z) ─────┤ slab streams
                 v                                            v
              scheduler ─── dispatch, abort ──> engine pool [grow > fuse > peel] x N
                 ^   ^                                        │ results
                 │   └── finals, retirement ─── checker <─────┘
                 │                                │      │
                 └── artificial masks ── handoff <┘      └─> frame ─> release ─> m_axis_cmt
 APB ─> regs (configuration, status, counters, irq, weight table) <─> core   flip_strobe_o, flip_o
```

Release 1.0 is the last release. This tree adds the first later feature, the
circuit-level graph, decoded by the engines and tested at the top level, and
mends faults found since: a window's final result lost when epochs close
faster than the frame packs their sections (present since release 1.0), a
window held behind the other basis's slab stream, a window passed over after
its issue was cancelled, not-decoded releases that delayed a dispatch past
`PickLatency`, RAM macro words read and written in one cycle, engine unit
inputs that reached RAM macros through logic, a preemption abort that
reached its port without a register, reset pins that reached ports and kept
registers without the reset controller, and two refusal and reset gaps of
the registers. `make pnr` passes on the current RTL, unit by unit.

## Features

- Run-time distance 3 to `D_MAX` (3, 5, 7, 11 or 17).
- Phenomenological graph with run-time space and time weights, or the
  circuit-level graph of a hook-avoiding CNOT order (space, time, space-time
  diagonal and hook edges, degree 12) with one weight per edge, chosen per
  experiment (`GRAPH`).
- Weight table of two banks per basis loaded over APB, with loaded state,
  per-bank counts of live experiments and refusals (`WEIGHT_BANK`,
  `WT_ADDR`, `WT_DATA`, `WT_STATE`), read at dispatch as a slab stream per
  basis.
- A, B and F windows per basis with boundary handoff.
- 2 to 8 union-find engines (growth, fusion, peeling), bit-exact with the
  Python reference model in both graphs, with a deterministic step count that
  bounds the engine's cycles and decides overflow.
- Duplicate checker that compares two copies, votes on three and retires a
  faulty engine without changing output timing.
- Every record and strobe released exactly `L` cycles after its closing beat,
  at any round rate, with release cycles at least `REL_GAP` apart.
- APB4 registers with status, interrupt, counters and a C header
  (`sw/sbq_regs.h`), and separate core and register resets.

## Documents

- Sandbag-QEC interface specification (`doc/interface.rst`): ports, formats,
  flag sections, windows, release timing, registers, weight table and resets.
- Sandbag-QEC decoding engine reference (`doc/decoder.rst`): the reference
  union-find that the engines implement bit for bit, its step costs, the
  circuit-level graph and the engine's implementation of it, and erasure and
  leakage flags.
- Sandbag-QEC verification report (`doc/verification.rst`): every measured
  figure with its make target and RTL, and what was not run.
- Sandbag-QEC design review (`doc/design_review.rst`): review findings and
  the tests that cover them.

## Build and test

The tools of CI are Verilator 5.052, slang, Verible, Yosys with `read_slang`,
SymbiYosys with Yices and Bitwuzla, eqy, a C compiler for the register
header's test, ccache for the simulation builds, and Python 3.11 with cocotb
2.1, pytest, pytest-xdist and NumPy. `.ci/run` checks for the tools, installs
ccache from Debian's packages where it is missing and the Python packages
with the `pip` of the `python3` on the path (which must accept installs, as a
virtual environment does), and runs the test command:

```
make ci
```

`make ci` runs the targets below. The coverage run is the test run, so the
suite runs once. On six cores or more, lint, elab and formal run beside the
coverage run and the mutants follow it; on fewer cores every target runs in
turn.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build, a second Verilator pass without assertions that fails on a reset used as data, slang on every synthesis top, and Verible's formatter in verify mode |
| `make elab` | Yosys elaboration, failing on a latch, loop, undriven or multiply driven net |
| `make formal` | the SymbiYosys proofs of `dv/formal` in `FORMAL_TASKS` |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` against their tests |
| `make coverage` | every cocotb bench and model test on coverage builds, then `dv/coverage/check_coverage.py` |

`make test` runs the same suite without coverage.
`SBQ_TESTCASE=<name> python3 -m pytest dv/tests/<file>` runs one cocotb test of
a file on each build that has it. The shipped builds are `D_MAX` 3 (two
engines), 5, 7, 11 and 17 (four engines), and the engine counts 3, 5, 7 and 8
at `D_MAX` 5 and 6 at `D_MAX` 3.

The targets below run outside CI. Synthesis, layout and the gate-level run
need the OpenROAD flow scripts, found through `FLOW_HOME`, and the gate-level
run needs Icarus Verilog 13.

| Target | What it runs |
|---|---|
| `make synth` | synthesis of the units and tops, with cells per module and slow-corner timing before placement, the worst path between two units of the full top included, and the input ports that reach a macro pin through logic, which fail the run of the engine and of each of its units |
| `make pnr` | the layout of every unit of the `D_MAX` 5 two-engine build but the engine, each whole (`make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2`), and of the engine unit by unit (`make pnr-engine-units`): fusion, peeling, load, control and correction at `D_MAX` 5 and 11, and growth, which is past 40,000 cells at every `D_MAX`, at the reduced size of `D_MAX` 3; each layout is checked by `syn/layout_check.tcl` for unrouted nets, DRC violations and negative slack at the WC and BC corners |
| `make gls` | the synthesized `D_MAX` 3 two-engine top in Icarus from unknown state, then a d = 3 experiment |
| `make sanity`, `make sanity-circuit-rtl` | the RTL's logical failure rates at d = 5 and 7, at 1 % noise or in circuit mode at 0.4 % per edge, the trials shared by `SANITY_WORKERS` simulations |
| `make sanity-circuit` | the model's logical failure rates in circuit mode |
| `make top-sweep` | the engine-count builds of `dv/tests/test_top_sweep.py` |
| `make top-long` | every case of the top-level files but the engine-count sweep, with the long ones that CI leaves out |
| `make soak-engine`, `make soak-engine-circuit` | random windows per `D_MAX` of 3, 5, 11 and 17 on the engine bench, in each graph |
| `make soak-top` | the stuck-node tests and the fault probe of `dv/tests/test_top_stuck.py` |
| `make engine-search` | a model search of dense phenomenological windows, run on the engine bench |
| `make formal-deep` | the proofs too long for CI |
| `make mutants-draw` | new mutant rows, drawn by `dv/mutants/draw_mutants.py` |

## Measured results

Each figure below names the make target that measured it and the RTL it was
taken on: "1.0" for release 1.0, "before circuit mode" for the RTL of the
landings after it up to the engines' circuit mode, "before the review fixes"
for the RTL of the landing that brought circuit mode, "before the write stage"
for the RTL of the landing before the RAM wrapper's write stage, the engine's
timing cuts and the last scheduler mends, "before the input flops" for the RTL
whose engine units took their clear, flush and distance from their ports into
RAM macro pins, "before the registered abort" for the RTL that differs from
the current RTL in the scheduler's preemption abort and not-decoded choice,
sent through logic, and in lacking the header marker and `FLAGS` register of
ingest and the register file, and "current" for the RTL of this tree. The
layouts of 1.0 and before circuit mode used port constraints that have since
changed (design review R56). The verification report gives each figure in
full.

| Figure | Result | Make target | RTL |
|---|---|---|---|
| Release timing | every record and strobe at exactly `T_close + L`, in every top-level test of both graphs | `make coverage` | current |
| Model agreement | every record of a non-overflow window equal to the model, in both graphs | `make coverage` | current |
| Circuit-level experiments at the top | every case of `test_top_circuit.py` at d = 3, 5 and 7 (both bases' A windows overflowing at once, diagonal chains across an A/B boundary, hooks at the boundaries, round 0 and the closing layer, mode, bank and distance changes, two `L` on one bank, partial loads, the round-0 write at every offset on both banks, each reset) equal to the model at exactly `L` | `make coverage` | current |
| Dispatch beside slab streams, `D_MAX` 11 | no ready window waits behind the other basis's port (design review C7 and dense traffic), both bases' A windows dispatched one pick apart with their slab streams side by side, no window released not decoded, `PickLatency` asserted in every test | `make coverage` (`test_top_dispatch.py`) | current |
| Both graphs in flight, d = 5 and 11 | windows of a phenomenological and a circuit-level experiment in the engines at once, each way, every record equal to the model at exactly `L` | `make coverage` (`test_top_dispatch.py`) | current |
| Withdrawn and deadline-aborted copies, `D_MAX` 5 and 11 | withdrawals from 3 cycles before to 1 after the copy's result, near the other copies' deadline, during a slab stream and 12 in 16 epochs at d = 11, and B and F copies aborted at their deadline; each meet as the specification gives it, every record equal to the model at exactly `L` | `make coverage` (`test_top_withdraw.py`) | current |
| Rounds back to back, C = U = 1, `BUDGET` 160, `L` 560 | every record complete at exactly `L` and equal to the model at d = 3 (300 rounds) and d = 11 (60 rounds) | `make coverage` (`test_top_rate.py`, `test_top_release.py`) | current |
| Circuit-level experiments at d = 11 | the random case, 44 of 44 windows duplicated at 0.1 % per edge, a stuck growth node retired 5 windows after the fault | `make top-long` (`test_top_circuit.py`) | before the review fixes |
| Circuit-level engine windows | 4,499 windows compared at `D_MAX` 3, 5, 11 and 17 (920, 1,424, 1,578 and 577, from 200, 200, 300 and 40 random windows and every stop-sweep limit), every corrected edge and check value equal to the model, no cycle past the step count, no assertion fired, 315 s | `make soak-engine-circuit` | before the input flops |
| Decoding sanity, 1 % noise, 400 periods | 6 logical failures at d = 5, 1 at d = 7, every record equal to the model | `make sanity` | before circuit mode |
| Decoding sanity, circuit mode, 0.4 % per edge, 400 periods (target: d = 7 below d = 5) | 0 logical failures at d = 5, 2 at d = 7, every record equal to the model, 63 and 52 overflow sections (missed) | `make sanity-circuit-rtl` | before the review fixes |
| Decoding sanity, circuit mode, 0.4 % per edge, 4,000 periods (target: d = 7 below d = 5) | 17 logical failures at d = 5, 12 at d = 7, every record equal to the model, 619 and 663 overflow sections | `make sanity-circuit-rtl SANITY_PERIODS=4000 SANITY_WORKERS=3` | before the write stage |
| Decoding sanity of the model alone, circuit mode, 0.4 % per edge, 4,000 periods | 30 logical failures at d = 5, 10 at d = 7 | `make sanity-circuit` | none |
| Engine rates, `D_MAX` 17 build (target 2 cycles) | phenomenological: 2.00 cycles per frontier vertex, 0.86 to 1.18 per fusion, 1.15 to 1.45 per peeled edge; circuit mode: 2.00, 1.00 to 1.12 and 1.16 to 1.22; the tests' target checks pass on the current RTL | `make coverage` (`test_step_costs`, `test_step_costs_circuit`) | before the review fixes |
| Engine cycles against step count | 200 densest of 10,200 searched phenomenological windows at `D_MAX` 5, 11 and 17, none past its count, no backstop | `make engine-search` | before circuit mode |
| Dense d = 11 experiments on four engines | every record at exactly `L` and equal to the model, no backstop, no retirement | `make coverage` (`test_top_dense.py`) | current |
| Stuck-node tests and fault probe at d = 11 | 8 passed, 1 expected failure (`test_stuck_fuse`), 2 failed: the fault probe's held growth support bit changed results and was never retired, the stuck-bit probe's held root-table bit changed nothing; no RAM wrapper collision assertion fired, 49 minutes | `make soak-top` | before the input flops |
| Duplicated windows, d = 11, 0.1 % noise | 44 of 44 | `make soak-top` | 1.0 |
| Stuck node to retirement, d = 11 (target 20 windows) | fusion 6, peeling 9, growth 22 windows | `make soak-top` | 1.0 |
| Random engine windows | 8,000, 1,846 of them overflow, no failure, no assertion fired, 817 s | `make soak-engine` | before the input flops |
| Engine-count sweep, 5 to 8 engines | 20 of 20 windows duplicated | `make top-sweep` | 1.0 |
| Formal proofs | every task of `make formal` ends as its file expects (release at exactly `L` unbounded at d = 3 with two engines, under the proofs' assumptions; a circuit-level experiment with both slab feeds covered to its last release) | `make formal` | current |
| Coverage | 98.6 % of lines, 98.9 % of branches, 117 of 117 cover points; suite 555 passed, 44 skipped (13 of them the flag tests that wait for `FlagsDecode`), 3 expected failures | `make coverage` | current |
| Mutants | 30 killed, 2 proved equivalent, 2 waived, 2 left the table with their line (M18 and M27, in the removed neighbour unit), of 36 rows | `make mutants` | current |
| Circuit-mode units at `D_MAX` 11, slow corner before placement (aim +300 ps) | engine 126,414 cells, 105 macros, +169.6 ps; growth 66,944 cells, 45 macros, +165.9 ps; fusion 24,996 cells, 36 macros, +201.0 ps; peeling 24,406 cells, 24 macros, +201.0 ps (missed for each); control 4,122 cells, +332.7 ps; no input port of the engine or its units reaches a macro pin through logic | `make synth-engine`, `make synth-<unit> SBQ_DMAX=11` | before the registered abort (engine RTL unchanged since) |
| Engine correction and control units at `D_MAX` 11, slow corner before placement (aim +300 ps) | correction 3,488 cells, +328 ps; control 4,185 cells, +379 ps | `make synth-engine_corr SBQ_DMAX=11`, `make synth-engine_ctrl SBQ_DMAX=11` | before the review fixes |
| `D_MAX` 5 engine, slow corner before placement | 100,667 cells, 19 macros, +245.2 ps | `make synth-engine-d5` | before the registered abort (engine RTL unchanged since) |
| Full top, `D_MAX` 11, four engines, slow corner before placement | 645,101 cells, 486 macros, +116.5 ps inside each engine (fusion landing register to a root-table macro), +254.8 ps between two units (growth evaluator to fusion), +347.5 ps at the ports (below the 300 ps aim) | `make synth-full` | current |
| Default top, slow corner before placement | 294,120 cells, +364.5 ps | `make synth` | 1.0 |
| Weight table, `D_MAX` 5, slow corner before placement | 2,114 cells, 2 macros, +340.5 ps | `make synth-weight_table SBQ_DMAX=5 SBQ_ENGINES=2` | before the write stage |
| Layout of the `D_MAX` 5 two-engine units with the earlier port constraints | ingest 8,490 cells (setup +219.1 ps, hold +24.8 ps at worst), handoff 3,633 (+891.0, +37.3), frame 2,714, checker 11,326 (+810.3, +37.8), each routed with 0 DRC violations; the other units all routed, setup +72.8 ps and hold +17.8 ps at worst | `make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2` | before circuit mode; the others 1.0 |
| Layout of the `D_MAX` 5 two-engine units | checker 19,267 cells (setup +312.4 ps at WC, hold +24.6 ps at the worse corner), frame 8,483 (+497.0, +32.7), handoff 3,683 (+887.0, +29.8), ingest 9,049 (+109.8, +26.5), register file 3,351 (+279.8, +25.7), release timer 13,921 (+392.7, +24.0), round buffer 7,622 (+786.5, +20.6), scheduler 33,006 (+205.1, +13.1), weight table 2,869 (+317.2, +22.5), each routed with 0 DRC violations and no unrouted net, setup and hold positive at WC and BC | `make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2` | current |
| Layout of the `D_MAX` 5 two-engine engine, unit by unit | fusion 18,211 cells (setup +50.7 ps at WC, hold +29.4 ps at the worse corner), peeling 16,189 (+183.7, +27.9), load 1,004 (+125.5, +19.9), control 4,409 (+287.7, +27.8), correction 1,726 (+433.2, +26.5); growth at the reduced size of `D_MAX` 3, 39,990 cells (+54.3, +25.8); each routed with 0 DRC violations and no unrouted net | `make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2`, `make pnr-grow SBQ_DMAX=3 SBQ_ENGINES=2` | current |
| Layout of the default engine, unit by unit | fusion 31,944 cells (setup +0.1 ps at WC, hold +19.6 ps at the worse corner), peeling 23,807 (+45.0, +31.6), load 2,702 (+82.7, +22.9), control 6,950 (+250.5, +26.6), correction 3,724 (+524.6, +29.3), each routed with 0 DRC violations and no unrouted net | `make pnr-<unit> SBQ_DMAX=11 SBQ_ENGINES=4` | current |
| Layout of the default engine before circuit mode, unit by unit | growth 16,892, fusion 23,136, peeling 11,100, load 2,572, control 5,476 and correction 2,845 cells, each routed with 0 DRC violations, setup +83.2 ps and hold +23.4 ps at worst | `make pnr-engine-units` | before circuit mode |
| Worst path between two units, `D_MAX` 3 two-engine top before placement | +730.8 ps, scheduler window table to release timer | `make synth-top SBQ_DMAX=3 SBQ_ENGINES=2` | 1.0 with the RAM wrapper of circuit mode |
| Gate-level run, synthesized `D_MAX` 3 top | control outputs known 18 cycles after reset, 3 records of a d = 3 experiment at exactly `L`, equal to the model | `make gls` | current |
| CI time (limit 120 minutes on two cores) | 60 and 78 minutes (3,605 s and 4,676 s) in two runs on a clean clone pinned to two cores, with every other run kept on the other six, coverage suite 2,090 s and 2,926 s | `.ci/run` | current |

## Known issues

The verification report lists the known issues, each with its reason
(section *Known issues*). The main ones of this tree are the following:
the engine, its growth, fusion and peeling units and the full top are below
the 300 ps synthesis aim, and the default engine's fusion unit meets setup
in its layout by 0.1 ps only; `make soak-top` fails its fault probe and its
stuck-bit probe; a pick that waits for scrubbing engines for its earliest
window can, by reading, cost a later-deadline window with a much larger need
its dispatch; and the stuck growth node is not retired within 20 windows.

Erasure and leakage flags are specified but not decoded yet. The `FLAGS`
register and the header marker `s_axis_syn_tuser` are built, and
`FlagsDecode` of `sbq_pkg` is cleared, so a round 0 with `FLAGS.enable` set
is rejected as an invalid configuration.
