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
decoding engine reference and built in the Python model, and not yet in the
RTL.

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
suite runs once.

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
| `make pnr` | the layout of every unit of the `D_MAX` 5 two-engine build on its own (`make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2`, engine and scheduler included) and of the default engine (`make pnr-engine`, whole or as its growth, fusion and peeling units and the rest), each checked by `syn/layout_check.tcl` for unrouted nets, DRC violations and negative slack at the WC and BC corners |
| `make gls` | the synthesized `D_MAX` 3 two-engine top in Icarus from unknown state, then a d = 3 experiment |
| `make sanity` | logical failure rates at 1 % noise, d = 5 and 7 |
| `make top-sweep` | the engine-count builds of `dv/tests/test_top_sweep.py` |
| `make top-long` | the long cases of `dv/tests/test_top_spec.py` (the configuration extremes with the largest `L`, the wrap of the round index, and the abort sweep at `D_MAX` 5) |
| `make soak-engine` | `SOAK_WINDOWS` random windows per `D_MAX` of 3, 5, 11 and 17 on the engine bench |
| `make soak-top` | the stuck-node tests and the fault probe of `dv/tests/test_top_stuck.py` |
| `make engine-search` | a model search of dense windows, run on the engine bench |
| `make formal-deep` | the proofs too long for CI |
| `make mutants-draw` | new mutant rows, drawn by `dv/mutants/draw_mutants.py` |

## Measured results

The figures below were taken on release 1.0 RTL unless a row says otherwise.
The verification report gives each of them in full.

| Figure | Result | Make target |
|---|---|---|
| Release timing | every record and strobe at exactly `T_close + L`, in every top-level test | `make test`, `make coverage` |
| Model agreement | every record of a non-overflow window equal to the model | `make test`, `make coverage` |
| Decoding sanity, 1 % noise, 400 periods | 5 logical failures at d = 5, 1 at d = 7 | `make sanity` |
| Duplicated windows, d = 11, 0.1 % noise | 44 of 44 | `make soak-top` |
| Stuck node to retirement, d = 11 (target 20 windows) | fusion 6, peeling 9, growth 22 windows | `make soak-top` |
| Engine rates, `D_MAX` 17 build (target 2 cycles) | 2.00 to 2.13 cycles per frontier vertex, 0.36 to 1.16 per fusion, 1.13 to 1.45 per peeled edge | `make test` |
| Random engine windows | 8,000, 1,620 of them overflow, no failure | `make soak-engine` |
| Engine-count sweep, 5 to 8 engines | 20 of 20 windows duplicated | `make top-sweep` |
| Formal proofs | every task passes, release at exactly `L` unbounded at d = 3 with two engines, under the proofs' assumptions | `make formal` |
| Coverage | 99.1 % of lines, 98.9 % of branches, 64 of 64 cover points | `make coverage` |
| Mutants | 26 of 30 killed, 2 proved equivalent, 2 waived | `make mutants` |
| Default top, slow corner before placement | 294,120 cells, +364.5 ps | `make synth` |
| Layout of the `D_MAX` 5 two-engine units | all routed, 0 DRC violations, setup +72.8 ps and hold +17.8 ps at worst | `make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2`, engine and scheduler by `make pnr-blocks` |
| Layout of the default engine, on an RTL before release 1.0 | global routing fails, 319 overflowing edges | `make pnr-engine` |
| Gate-level run | control outputs known 18 cycles after reset, 3 records at exactly `L`, equal to the model | `make gls` (as `make gls-synth`) |
| CI time, eight cores beside other runs | 4,303 s | `.ci/run` |

## Known issues

- The `D_MAX` 5 two-engine top is laid out unit by unit only, because a flat top does not fit 24 GB and a hierarchical one did not fit a session.
- No layout times a path between two units, because each unit is laid out on its own.
- The default engine does not route whole (319 overflowing edges, RTL before release 1.0), because of congestion at the fusion link tables.
- The scheduler is 21,157 cells at `D_MAX` 5, two engines, against an aim of 15,000, because its 16 entries are compared in parallel.
- The `D_MAX` 3 top is 89 % of the `D_MAX` 5 one, because the engine and scheduler pipelines follow the rates.
- The peel takes 2.21 to 2.84 cycles per tree edge, because the leaf search and the peel run in sequence.
- The stuck growth node is retired after 22 windows at four engines, 21 at eight and not within 34 at three, against 20, because it changes two compared windows at most.
- `make soak-top` fails its fault probe's check of retirement within 20 windows, for the same reason.
- A B window picked when only a mismatched pair is idle runs on it again (design review R21), because it does not wait for a third engine.
- At three engines an engine meets two partners within three epochs, not two (`test_pairing_epochs`), for the reason in the design review.
- A waiting window needs up to 19 cycles of room, not `PickLatency` (`test_restart_during_qualify`), because a pick restart waits on qualification.
- Dense windows overrun a pass's step charge by 35, 47 and 344 cycles at `D_MAX` 5, 11 and 17, because the RTL does not bound find depth.
- `CostStop` rests on measurement, not on a proved worst case.
- A backstop result comes one cycle after the work limit (`test_backstop_within_limit`), and reaches no record because the deadline abort wins.
- A hang of a copy whose limit was cut by its deadline counts as a deadline abort, not in `STATUS.backstop`, because the abort wins (found by reading, not tested).
- The `control` bmc tasks reach no dispatch, because the dispatch need exceeds the smallest `BUDGET`, so no proof shows that every launched window reaches a final result.
- One legal `L` and `BUDGET` per experiment and handoff flags falling only at a clear are assumed and not discharged, and the frame is in no proof.
- The 22-bit scheduler times are checked by assertions and a 16-cycle bmc only, because no unbounded proof covers them.
- Release spacing is compared modulo 2^22, so a record held back for three million cycles can hold a closing beat up to `2 * R_MAX` cycles longer.
- CI takes 4,303 s against an aim of ten minutes, because of the top-level tests.
- `rtl/sbq_scheduler.sv` has about 900 lines of logic, past the split at 600, because the formal harnesses reach into its state.
- The fault probe cannot silence the faulted engine's assertions alone, because Verilator 5.052 ignores the scope of `$assertoff`.
- Retirement for held link and peel-state RAM bits is tested only in the fault probe, because those bits stop other tests on an engine assertion.
- The checker can use a faulted copy on a mismatch, because the interface specification's copy choice allows it.
- An engine can be dispatched up to three cycles after its retirement is written, as the interface specification states.
- Header holds of `s_axis_syn_tready` are counted but not judged, because the specification bounds no round unpacking.
- Which copy `LAST_ERR` names first is not specified, so the bench checks the set of engines only.
- Mutant M12 is equivalent only under the engine's drive rules, because a cut write-back differs at the evaluator's ports.
- The frontier lists and feed queue repeat one landing logic, and four top-level test files one clearing helper, written twice over.
- At `D_MAX` 11 only the three- and eight-engine builds run, because of run time.
- The sanity result rests on 100 trials per distance, so another seed has a few per cent chance of not showing d = 7 lower.
- The scheduler's fast-corner hold slack, +17.8 ps, is positive but below the flow's 20 ps repair margin.
- A same-word read and write of a 1R1W macro is undefined in the platform views, so the wrappers assume the old word.
- `pslverr_o` can pulse outside an access phase when a setup phase is abandoned as `presetn_i` falls, because its flop has no reset.
- Not run on release 1.0 RTL: the two-core CI time, the default engine's layout, and `make formal-deep` but its `control` path tasks.
- (known issues of this session's changes are added at integration)
