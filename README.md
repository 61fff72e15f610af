# Sandbag-QEC

Sandbag-QEC is a streaming union-find decoder for rotated surface-code
experiments, written in SystemVerilog. It decodes the X and Z bases of one
patch at one syndrome round per microsecond on a 480 MHz clock, in A and B
windows spread over a pool of identical engines with a duplicate checker, and
releases every commit record and logical-flip strobe a programmable number of
cycles (L) after the closing beat of the last round it depends on.

```
 s_axis_syn ─> ingest ─> round buffer (X ring, Z ring) ───────┐
                 │ round events, release reservations         │ defect streams
                 v                                            v
              scheduler ─── dispatch, abort ──> engine pool [grow > fuse > peel] x N
                 ^   ^                                        │ results
                 │   └── finals, retirement ─── checker <─────┘
                 │                                │      │
                 └── artificial masks ── handoff <┘      └─> frame ─> release ─> m_axis_cmt
 APB ─> regs (configuration, status, counters, irq) <─> all units      flip_strobe_o, flip_o
```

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
| `make lint` | Verilator `-Wall` and slang on every shipped build (D_MAX 3, 5, 7, 11, 17 at four engines, 2 to 8 engines at D_MAX 11) |
| `make test` | every cocotb bench and the model's unit tests, fixed seeds, assertions on, random initial state |
| `make elab` | Yosys elaboration of the whole design, failing on a latch, loop, undriven or multiply driven net |
| `make mutants` | the one-line RTL faults of the mutant table against their tests |

## Status

This section is filled in with the measured results.

## Known issues

This section lists every failing test, missed target and feature not built.
