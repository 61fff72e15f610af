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

## Documents

- `doc/interface.rst`: ports, packet and record formats, windows, release
  timing, registers and resets.
- `doc/decoder.rst`: the decoding graph and the reference union-find that the
  engines implement bit for bit.
- `doc/design_review.rst`: review findings and the tests that cover them.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, and Python 3.11
with cocotb 2.1 and pytest. `.ci/run` installs the Python packages and runs the
test command:

```
make ci
```

`make ci` runs the targets below.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build (`D_MAX` 3, 5, 7, 11, 17 at four engines, 2 to 8 engines at `D_MAX` 11) |
| `make test` | every cocotb bench and the model's unit tests, fixed seeds, assertions on, random initial state |
| `make elab` | Yosys elaboration of the whole design at `D_MAX` 3 with two engines and at the default build, failing on a latch, loop, undriven or multiply driven net |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` against their tests (30 drawn, one row gone with its line) |

Outside CI, `make synth` synthesizes the units and a reduced top with the
OpenROAD flow scripts and times them at the ASAP7 slow corner, and
`make sanity` measures the logical failure rates at 1 % noise (about 16
minutes).

## Measured results

Timing at the release: every record and strobe of every top-level test
(`make test`, `dv/tests/test_top.py`) is checked for zero cycles of deviation
from `T_close + L`, and every one of those tests passes.

Decoding sanity, measured by `make sanity` (before the scheduler's last
change, which affects how many copies run, not the decoding) on the `D_MAX` 7
build at the
scaled rates, 1 % data and measurement noise, 100 trials of four commit periods
per distance (400 periods). Every record agreed with the model.

| d | Periods | Logical failures | Rate per trial |
|---|---|---|---|
| 5 | 400 | 5 | 0.05 |
| 7 | 400 | 1 | 0.01 |

Duplicate checker, measured by `make test` (`dv/tests/test_top.py`, default
build, d = 11, 0.1 % noise): a data-mask bit of engine 2 held at 1 was located
and the engine retired 6 windows after the fault, with no other engine retired
and every record on time, and 18 of the run's 28 windows ran on two or more
copies.

Mutants, measured by `make mutants`: of the 29 rows, 25 are killed by their
tests, one is proved equivalent with eqy, two are waived as equivalent with
their reasons, and one waits (see known issues).

Engine step rates, measured by `make test`
(`dv/tests/test_engine_smoke.py::test_step_costs`, `D_MAX` = 17 build). The
targets are one frontier vertex, one fusion and one peeled edge per two cycles
or better.

| d | Cycles per frontier vertex | Per fusion | Per tree edge (leaf search and peel) | Worst pass turnaround |
|---|---|---|---|---|
| 5 | 2.0 | 0.46 | 2.74 | 17 |
| 7 | 2.0 | 0.92 | 2.36 | 18 |
| 11 | 2.0 | 1.16 | 2.21 | 19 |
| 17 | 2.0 | 1.10 | 2.16 | 17 |

Slow-corner timing before placement at 2,083 ps, measured by `make synth`
(zero wire load, high-fanout nets buffered in memory before timing). The
figures were taken before the last changes to the scheduler (waiting for
scrubbing engines), the ingest query register and the engine's removed idle
flag, and have not been taken again.

| Target | Cells | Setup slack (ps) |
|---|---|---|
| engine, `D_MAX` 11 | 144,878 | +366.9 |
| ingest | 11,901 | -63.9 (port to port, measured before its query time was registered) |
| round buffer | 14,795 | +753.5 |
| scheduler | 43,384 | -228.4 (port to port) |
| checker | 29,306 | +11.6 |
| release | 10,990 | +344.9 |
| frame | 5,158 | +906.9 |
| top, `D_MAX` 5, two engines | 469,275 | +11.6 (port to port), +239.3 register to register |

## Known issues

- The scheduler's launch and dispatch outputs depend on its engine inputs in
  the same cycle. Synthesized alone with a third of the period on each side of
  the port, the path misses by 228 ps. In the reduced top the same paths meet.
- With exactly three enabled engines every engine meets two different
  partners within three epochs, not two as design review finding R8 asks.
- One pick is in flight at a time in the scheduler, about 9 cycles per
  dispatch.
- `make pnr` has not been run. The `D_MAX` 5 two-engine top has 469,275 cells,
  because arrays up to 4,096 bits are held in flops, which is past what the flow
  routes here. A reduced or unit-by-unit layout is not set up.
- The gate-level run from X in Icarus has not been set up.
- Coverage and formal (SymbiYosys) targets are not built, so the root-parity
  proof and the control-path proofs of the requirements do not exist yet. The
  root-parity invariant is checked in simulation by `dv/tests/test_fuse.py`.
- The decoding sanity figures rest on 100 trials per distance. A model-only
  estimate over 1,000 trials gives 65 failures at d = 5 against 23 at d = 7, so
  another seed could, with a chance of a few per cent, not show d = 7 lower.
- A loss of corrections in the peeling unit was reported once by the engine
  bench and could not be reproduced on the current RTL.
- A growth pass that stops before its first vertex is not charged by the step
  counter but takes about 15 cycles. The spare cycles of the other costs cover
  it, and a per-window assertion checks that cycles never exceed steps.
- `rtl/sbq_engine.sv` holds about 640 lines of logic, above the 600-line guide.
- Mutants: row M12 (`rtl/sbq_grow_eval.sv`, the write phase of the visited
  bits) survives its test and is equivalent by analysis, but the comparison
  harness that would prove it is not written, so the row waits in
  `dv/mutants/pending_units.txt`. Rows M17 and M30 are waived as equivalent,
  with their reasons in `dv/mutants/waived.tsv`, and M27 is proved equivalent
  by `dv/mutants/eqy/M27.eqy`. Row M21 left the table because its line was
  dead logic and was removed.
- The CI run (`.ci/run`) took 22 minutes on eight cores. On a two-core
  machine the top-level tests and the mutant runs would take most of the
  two-hour limit.
