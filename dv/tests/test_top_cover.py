# =============================================================================
# test_top_cover.py : whole-decoder tests for coverage gaps
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sbq_env import (  # noqa: E402
    RESET_GRACE, Packet, generate, new_bench, scaled_cfg)
from sbq_top_build import TopBuilds  # noqa: E402
from model.experiment import scaled_rates  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "3"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "6"))

# ingest parser states, as the RTL encodes them
ST_HEADER = 0
ST_PAYLOAD = 1
ST_DROP = 2

RESET_LENGTH = 16


def parser_state(dut):
    ingest = dut.u_ingest
    return int(ingest.state_q.value), int(ingest.active_q.value)


async def reset_in_state(bench, which, state, active, limit=20_000):
    """Waits cycle by cycle for the ingest parser to be in `state` (and, for
    the header state, with or without an experiment), then drops the reset
    pin in the next cycle and checks that the parser was still there."""
    deadline = bench.cycle + limit
    while parser_state(bench.dut) != (state, active):
        if bench.cycle > deadline:
            bench.fail(f"stimulus: ingest never reached state {state} "
                       f"(active {active}) for the {which} reset")
        await bench.run_cycles(1)
    fall = bench.cycle + 1
    bench.pulse_reset(which, fall, RESET_LENGTH)
    await bench.wait_cycle(fall - 1)
    if parser_state(bench.dut) != (state, active):
        bench.fail(f"stimulus: ingest left state {state} before the {which} "
                   f"reset pin fell in cycle {fall}")
    await bench.wait_cycle(fall + RESET_LENGTH + RESET_GRACE)
    if which == "core":
        await bench.wait_core_ready()


def stray_packet(beats, label):
    """A packet with round index 5 and no experiment active, which ingest
    drops beat by beat. Every beat has a nonzero round field, so a tail
    parsed as a header after a core reset is dropped as well."""
    words = [5] + [0x0007_0000_0000_0003] * (beats - 1)
    return Packet(words, label=label)


# =============================================================================
# Resets against every parser state
# =============================================================================

@cocotb.test()
async def test_resets_per_parser_state(dut):
    """Core reset and APB reset alone, each in every state of the ingest
    parser: header with no experiment, header between rounds of a running
    experiment, payload and drop. Records of the experiments that are not
    cut stay exact."""
    bench = await new_bench(dut, "test_resets_per_parser_state", 1)
    d = 3
    xcfg = scaled_cfg(d)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)

    # header, no experiment
    await reset_in_state(bench, "core", ST_HEADER, 0)
    await reset_in_state(bench, "apb", ST_HEADER, 0)
    await bench.configure(xcfg)

    # drop, on a long stray packet each
    for which in ("core", "apb"):
        bench.send([stray_packet(24, f"stray before {which} reset")])
        await reset_in_state(bench, which, ST_DROP, 0)
        await bench.drain()
        await bench.configure(xcfg)

    # header between rounds, and payload with the payload beat held back
    for n, which in enumerate(("core", "apb", "core", "apb")):
        exp = generate(d, 4 * d + 2, 0.02, seed=bench.seed + n)
        gap = 0.9 if n >= 2 else 0.0
        bench.send_experiment(exp, xcfg, gap=gap, period=period)
        state = ST_PAYLOAD if n >= 2 else ST_HEADER
        await bench.run_cycles(2 * period)
        await reset_in_state(bench, which, state, 1 if state == ST_HEADER
                             else parser_state(dut)[1])
        await bench.drain()
        await bench.configure(xcfg)


# =============================================================================
# Copies
# =============================================================================

@cocotb.test()
async def test_voted_copies(dut):
    """Six engines: the X and Z windows that become ready together share the
    idle engines, three copies each, so their sections are voted."""
    bench = await new_bench(dut, "test_voted_copies", 2)
    bench.sb.full_limit = True
    d = 3
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)
    exp = generate(d, 5 * d + 1, 0.02, seed=bench.seed)
    bench.send_experiment(exp, xcfg)
    await bench.drain()
    await bench.check_counters()
    if bench.sb.tally["voted"] == 0:
        bench.fail("no section ran on three copies")


# =============================================================================
# Build
# =============================================================================

BUILDS = TopBuilds("test_top_cover", {
    "dmax3_e6": (3, 6, ["test_resets_per_parser_state", "test_voted_copies"]),
})

globals().update(BUILDS.pytest_functions())
