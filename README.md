# Sandbag-QEC

Sandbag-QEC is a streaming union-find decoder for rotated surface-code
experiments, written in SystemVerilog. It decodes the X and Z bases of one
patch at one syndrome round per microsecond on a 480 MHz clock, on a pool of
identical engines with a duplicate checker, and releases every commit record
and logical-flip strobe `L` cycles after the closing beat of the last round it
depends on.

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

Release 1.0 is the last release. Every feature of the requirements is in the
RTL and tested at the top level, and no data corruption or hang is known. The
engine's step count bounds its cycles in every window: each link that a find
follows is a counted step, and a growth visit or fusion entry is taken only
while it, the peel of every tree edge and the finish fit within the work
limit. The first later feature, the circuit-level graph, is specified in the
decoding engine reference and the interface specification and decoded by the
Python model. Its registers and weight table are in the RTL, but the engines
do not decode it yet, so a round 0 in circuit mode is rejected.

## Features

- Run-time distance 3 to `D_MAX` (3, 5, 7, 11 or 17), phenomenological graph
  with run-time space and time weights.
- A, B and F windows per basis with boundary handoff.
- 2 to 8 union-find engines (growth, fusion, peeling), bit-exact with the
  Python reference model, with a deterministic step count that bounds the
  engine's cycles and decides overflow.
- Duplicate checker that compares two copies, votes on three and retires a
  faulty engine without changing output timing.
- Every record and strobe released exactly `L` cycles after its closing beat.
- APB4 registers with status, interrupt, counters and a C header
  (`sw/sbq_regs.h`), and separate core and register resets.
- Weight table for the circuit-level graph, two banks per basis loaded over
  APB, with loaded state, per-bank counts of live experiments and refusals
  (`GRAPH`, `WEIGHT_BANK`, `WT_ADDR`, `WT_DATA`, `WT_STATE`).

## Documents

- Sandbag-QEC interface specification (`doc/interface.rst`): ports, formats,
  windows, release timing, registers and resets.
- Sandbag-QEC decoding engine reference (`doc/decoder.rst`): the reference
  union-find that the engines implement bit for bit, its step costs, and the
  circuit-level graph.
- Sandbag-QEC verification report (`doc/verification.rst`): every measured
  figure with its make target and RTL, and what was not run.
- Sandbag-QEC design review (`doc/design_review.rst`): review findings and
  the tests that cover them.

## Build and test

The tools of CI are Verilator 5.052, slang, Verible, Yosys with `read_slang`,
SymbiYosys with Yices and Bitwuzla, eqy, a C compiler for the register
header's test, and Python 3.11 with cocotb 2.1, pytest, pytest-xdist and
NumPy. `.ci/run` checks for the tools, installs the Python packages with the
`pip` of the `python3` on the path (which must accept installs, as a virtual
environment does) and runs the test command:

```
make ci
```

`make ci` runs the targets below. The coverage run is the test run, so the
suite runs once. On six cores or more, lint, elab and formal run beside the
coverage run and the mutants follow it; on fewer cores every target runs in
turn.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build, and Verible's formatter in verify mode |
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
| `make synth` | synthesis of the units and tops, with cells per module and slow-corner timing before placement, the worst path between two units of the full top included |
| `make pnr` | the layout of every unit of the `D_MAX` 5 two-engine build on its own (`make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2`, engine and scheduler included) and of the default engine unit by unit (`make pnr-engine-units`: growth, fusion, peeling, load, control and correction), each checked by `syn/layout_check.tcl` for unrouted nets, DRC violations and negative slack at the WC and BC corners |
| `make gls` | the synthesized `D_MAX` 3 two-engine top in Icarus from unknown state, then a d = 3 experiment |
| `make sanity` | logical failure rates at 1 % noise, d = 5 and 7 |
| `make sanity-circuit` | the model's logical failure rates in circuit mode at a per-edge rate of 0.4 %, d = 5 and 7 |
| `make top-sweep` | the engine-count builds of `dv/tests/test_top_sweep.py` |
| `make top-long` | every case of the top-level files but the engine-count sweep, with the long ones: the largest `L`, the configuration extremes, the wrap of the round index, the abort sweep at `D_MAX` 5 and the full sweeps and random mixes that CI thins |
| `make soak-engine` | `SOAK_WINDOWS` random windows per `D_MAX` of 3, 5, 11 and 17 on the engine bench |
| `make soak-top` | the stuck-node tests and the fault probe of `dv/tests/test_top_stuck.py` |
| `make engine-search` | a model search of dense windows, run on the engine bench |
| `make formal-deep` | the proofs too long for CI |
| `make mutants-draw` | new mutant rows, drawn by `dv/mutants/draw_mutants.py` |

## Measured results

Each figure below names the make target that measured it and the RTL it was
taken on: "1.0" for release 1.0, "previous" for the RTL of the previous
landing (the engine before its control became a unit of its own, with no
weight table) and "current" for the RTL of this tree. The
verification report gives each of them in full.

| Figure | Result | Make target | RTL |
|---|---|---|---|
| Release timing | every record and strobe at exactly `T_close + L`, in every top-level test | `make coverage` | current |
| Model agreement | every record of a non-overflow window equal to the model | `make coverage` | current |
| Decoding sanity, 1 % noise, 400 periods | 6 logical failures at d = 5, 1 at d = 7, every record equal to the model, 40 and 52 overflow sections | `make sanity` | previous |
| Weight table and its registers | every APB transfer equal to the model in data, `pslverr` and wait states, with core and APB resets, the write in the round-0 cycle at every offset on the unit bench | `make coverage` (`test_top_weights.py`, `test_weight_table.py`) | current |
| Decoding sanity of the model alone, circuit mode, 0.4 % per edge, 4,000 periods | 30 logical failures at d = 5, 10 at d = 7 | `make sanity-circuit` | none |
| Engine cycles against step count | 200 densest of 10,200 searched windows at `D_MAX` 5, 11 and 17, none past its count, no backstop | `make engine-search` | previous |
| Dense d = 11 experiments on four engines | every record at exactly `L` and equal to the model, no backstop, no retirement | `make coverage` (`test_top_dense.py`) | current |
| Engine rates, `D_MAX` 17 build (target 2 cycles) | 2.00 cycles per frontier vertex, 0.86 to 1.18 per fusion, 1.15 to 1.45 per peeled edge | `make coverage` (`test_step_costs`) | current |
| Duplicated windows, d = 11, 0.1 % noise | 44 of 44 | `make soak-top` | 1.0 |
| Stuck node to retirement, d = 11 (target 20 windows) | fusion 6, peeling 9, growth 22 windows | `make soak-top` | 1.0 |
| Random engine windows | 8,000, 1,620 of them overflow, no failure | `make soak-engine` | 1.0 |
| Engine-count sweep, 5 to 8 engines | 20 of 20 windows duplicated | `make top-sweep` | 1.0 |
| Formal proofs | every task of `make formal` ends as its file expects (release at exactly `L` unbounded at d = 3 with two engines, under the proofs' assumptions; the `control` path tasks reach A and B dispatches, finals and two releases) | `make formal` | current |
| Coverage | 98.8 % of lines, 99.0 % of branches, 64 of 64 cover points; suite 383 passed, 24 skipped, 3 expected failures | `make coverage` (eight-core CI run) | current |
| Mutants | 28 of 32 killed, 2 proved equivalent, 2 waived (M35 and M36 drawn for the weight table) | `make mutants` (two-core CI run) | current |
| `D_MAX` 5 engine, slow corner before placement | 36,138 cells, 21 macros, +257.9 ps | `make synth-engine-d5` | previous |
| Default top, slow corner before placement | 294,120 cells, +364.5 ps | `make synth` | 1.0 |
| Layout of the `D_MAX` 5 two-engine units | all routed, 0 DRC violations, setup +72.8 ps and hold +17.8 ps at worst | `make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2` (engine and scheduler as blocks of the former hierarchical flow) | 1.0 |
| Layout of the default engine, unit by unit | growth 16,892, fusion 23,136, peeling 11,100, load 2,572, control 5,476 and correction 2,845 cells, each routed with 0 DRC violations, setup +83.2 ps and hold +23.4 ps at worst | `make pnr-engine-units` | current |
| Layout of the default engine, whole | 48,481 cells, 93 macros; global routing with no overflow (319 overflowing edges before the RAM wrapper change); detailed routing stopped by memory at 23.9 GB | `make pnr-engine` | 1.0 with the current RAM wrapper |
| Worst path between two units, `D_MAX` 3 two-engine top before placement | +730.8 ps, scheduler window table to release timer | `make synth-top SBQ_DMAX=3 SBQ_ENGINES=2` | 1.0 with the current RAM wrapper |
| Gate-level run, synthesized `D_MAX` 3 top | control outputs known 18 cycles after reset, 3 records at exactly `L`, equal to the model | `make gls` | 1.0 |
| CI time, eight cores, nothing beside it | 3,466 s (58 minutes): coverage suite 1,927 s with lint, elab and formal beside it, mutants after it; two formal tasks timed out at 15 minutes beside the suite, since given 40 (both then passed in 6.5 minutes) | `.ci/run` | current |
| CI time, pinned to two cores | 5,131 s (86 minutes): lint and elab 2 minutes, formal 11, mutants 18, coverage suite 54; one flaky item since fixed | `.ci/run` | current, before its last fix |

## Known issues

- Circuit-level graph: specified, decoded by the model (`dv/model/circuit.py`, `dv/model/unionfind.py`) and given registers and a weight table in the RTL, but the engines, the scheduler's slab load and the handoff's diagonal crossings are not built, so a round 0 in circuit mode is rejected as an invalid configuration.
- The weight table's bank latch, live counts and release are tested on the unit bench only, because no circuit-mode experiment is taken at the top yet.
- A weight-table write in the cycle in which a round 0 latches its bank is refused through a path from the syndrome stream across ingest and the table into the register file (design review R48), which synthesis removes only while circuit mode is rejected.
- A weight word needs every field but field 2 nonzero, even fields that no edge uses at the run-time `d`, because the table is loaded before `d` is known.
- The weight table has no synthesis top or layout of its own, so its RAM mapping has not been through the flow.
- A first half written in the round-0 cycle is taken, so its bank reads as not loaded while the experiment that latched it runs, though no stored word changes.
- That a `WT_DATA` read ends a pair of halves, and that a second half is refused as the first write after an APB reset, are seen at the top only together with a `WT_ADDR` write, which ends a pair too.
- The architecture names a visit's weight words as those of p, p - a, p - b and the plaquette across the hook, but they are those of p, p ± a, p ± b and p + a + b, still at most two per bank.
- The circuit-mode step costs rest on a bank schedule that no RTL shows yet: two reads and two writes per bank in a visit's two cycles, the far ends' visited bits read in the same cycles, and a visit's twelve fusion-queue entries and appends written at the visit rate. The decoding engine reference states each assumption.
- The interface specification's dispatch need does not yet hold the slab load of circuit mode, which the model's `dispatch_threshold` adds.
- In circuit mode at 0.4 % per edge, 400 commit periods show d = 7 lower than d = 5 with a chance of about 78 % only, and 4,000 periods are needed for a clear result. At the scaled `BUDGET` of the test rates about 8 % of those trials hold an overflow window.
- The circuit-level noise model has single faults and measurement flips only, because correlated two-qubit faults and Y errors that join the bases are not specified.
- The architecture placed the hook edge in the (a, b) face, but it runs along a, b and t (design review C6), so the plan's wording is wrong while its bank rule still holds.
- The `D_MAX` 5 two-engine top is laid out unit by unit only, because a flat top does not fit 24 GB.
- The default engine is laid out unit by unit only, because whole its detailed routing needs more than the 23.9 GB this machine has, so the paths between its units and the engine's lookup multiplexer are timed before placement only (`make synth-engine`).
- `make pnr` has not run whole on the current RTL: the default engine's units and the `D_MAX` 5 frame were laid out on it, and the other `D_MAX` 5 units on release 1.0 RTL (engine and scheduler as blocks of the former hierarchical flow), because the engine's units took the layout time.
- The worst path between two units was taken on the `D_MAX` 3 top only, because the full top's synthesis (`make synth-full`) was not run on the current RTL, and it leaves out the top's own registers and ports.
- The scheduler is 21,157 cells at `D_MAX` 5, two engines (release 1.0 RTL), against an aim of 15,000, because its 16 entries are compared in parallel.
- The `D_MAX` 3 top is 89 % of the `D_MAX` 5 one (release 1.0 RTL), because the engine and scheduler pipelines follow the rates, not the distance.
- The peel takes 2.02 to 2.84 cycles per tree edge, because the leaf search and the peel run in sequence.
- The step rule charges every tree edge's peel at the window's largest root height and reserves the worst case of the next entry, so dense windows overflow well before the engine needs (the densest searched windows used 20 to 48 % of their count).
- Near the limit the fusion unit decides entries one per two cycles on the exact margin, so fusion is slower there than in the rest of a pass.
- `CostGrowPass`, `CostFusePass` and `CostStop` are derived from the pipeline's stage counts and checked by measurement, not proved.
- The scheduler's dispatch need does not hold `CostStop`, which its dispatch slack of 64 cycles covers.
- A pick result that finds its issue stalled by a round-buffer port for longer than the specified 4 cycles is picked again, and no test reaches that case.
- When a window is urgent, windows still in qualify miss its pick and share only the engines left, and no test covers that share.
- A held root-table bit of the fusion unit that lands on a root's height changes only the step count, which no compared value holds, so its engine is never retired (`test_stuck_fuse`, strict expected failure, design review R47).
- The stuck growth node is retired after 22 windows at four engines, 21 at eight and not within 34 at three (release 1.0 RTL), against 20, because it changes two compared windows at most.
- `make soak-top` fails its fault probe's check of retirement within 20 windows, for the same reason.
- A B window picked when only a mismatched pair is idle runs on it again (design review R21), because it does not wait for a third engine.
- At three engines an engine meets two partners within three epochs, not two (`test_pairing_epochs`, strict expected failure), for the reason in the design review.
- No proof shows that every launched window reaches a final result, because the `control` bmc from free inputs reaches a dispatch at step 21 but no release within its 32 cycles, and the path tasks follow one constant experiment.
- One legal `L` and `BUDGET` per experiment and handoff flags falling only at a clear are assumed and not discharged, and the frame is in no proof.
- The 22-bit scheduler times are checked by assertions and a bounded proof only, because no unbounded proof covers them.
- Release spacing is compared modulo 2^22, so a record held back for three million cycles can hold a closing beat up to `2 * R_MAX` cycles longer.
- The eight-core CI run takes 58 minutes, against an aim of 30, because the formal tasks run beside the eight-worker coverage suite are starved (two spacing tasks needed over 15 minutes there, against 3.5 alone), and the mutants follow both.
- The largest `L`, the configuration extremes and the wrap of the round index run only in `make top-long`, because each takes over a million cycles, so no CI test at the top reaches the largest `L` or the wrap.
- Tests that force the engine's result or idle outputs act on the wire out of the engine's control unit, so its assertions on those outputs see the values it drives, not the forced ones.
- The fault probe cannot silence the faulted engine's assertions alone, because Verilator 5.052 ignores the scope of `$assertoff`.
- Retirement for held link and peel-state RAM bits is tested only in the fault probe, because those bits stop other tests on an engine assertion.
- The checker can use a faulted copy on a mismatch, because the interface specification's copy choice allows it.
- An engine can be dispatched up to three cycles after its retirement is written, as the interface specification states.
- Header holds of `s_axis_syn_tready` are counted but not judged, because the specification bounds no round unpacking.
- Which copy `LAST_ERR` names first is not specified, so the bench checks the set of engines only.
- Mutant M12 is equivalent only under the engine's drive rules, because a cut write-back differs at the evaluator's ports.
- At `D_MAX` 11 only the three- and eight-engine builds run a top-level test of the engine count, because of run time.
- The sanity result rests on 100 trials per distance, so another seed has a few per cent chance of not showing d = 7 lower.
- The scheduler's fast-corner hold slack, +17.8 ps (release 1.0 RTL), is positive but below the flow's 20 ps repair margin.
- A same-word read and write of a 1R1W macro is undefined in the platform views, so the wrappers assume the old word.
- `pslverr_o` can pulse outside an access phase when a setup phase is abandoned as `presetn_i` falls, because its flop has no reset.
- Not run on the current RTL: `make sanity`, `make engine-search`, `make soak-engine`, `make soak-top`, `make top-sweep`, `make top-long`, `make gls`, `make synth`, `make pnr` of the `D_MAX` 5 units but the frame, and `make formal-deep`.
