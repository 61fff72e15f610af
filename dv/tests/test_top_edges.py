# =============================================================================
# test_top_edges.py : retirement and reset edges under traffic
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sbq_env import (  # noqa: E402
    FENCE_RISE, REG, RESET_GRACE, STATUS_ALL, STATUS_BIT, generate, new_bench,
    scaled_cfg)
from sbq_top_build import TopBuilds  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "3"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "2"))

ENGINE_MASK = (1 << ENGINES) - 1

# settle time of a core level before it is read back
MARGIN = 16

# core pin low time, in cycles
RESET_LENGTH = 12

# rounds of the short experiment, sent back to back
FAST_PERIOD = 8


def running_engines(dut):
    """Engines that the scheduler has a copy running on."""
    return int(dut.u_scheduler.u_engines.running_q.value)


# =============================================================================
# Retirement of a busy engine as the core reset pin falls
# =============================================================================

@cocotb.test()
@cocotb.parametrize(offset=[-3, -2, -1, 0, 1, 3, 4, 5])
async def test_retire_busy_core_reset(dut, offset):
    """ENG_RETIRE of an engine that runs a copy of an A window, completing
    `offset` cycles after the core reset pin falls (before it when
    negative). A write whose setup phase finds the core fence up, from
    FENCE_RISE cycles after the pin falls, completes with pslverr and
    retires nothing. Any earlier write reaches the running core, so
    STATUS.retired is set although the core reset follows within a few
    cycles, and the core reset then returns the engine to service. A new
    experiment after the reset is decoded exactly, on every engine."""
    bench = await new_bench(dut, f"test_retire_busy_core_reset/offset={offset}",
                            41)
    d = 3
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)
    await bench.write("STATUS", STATUS_ALL)

    # a short experiment whose packets are all in before the reset
    exp = generate(d, 2 * (2 * d) + 1, 0.03, seed=bench.seed)
    packets = bench.send_experiment(exp, xcfg, period=FAST_PERIOD)
    busy = 0
    for _ in range(400):
        await bench.run_cycles(1)
        busy = running_engines(dut)
        if busy and not bench.syn.busy():
            break
    if not busy or bench.syn.busy():
        bench.fail(f"stimulus: no copy running once the {len(packets)} "
                   "packets were in")
    victim = (busy & -busy).bit_length() - 1

    done = bench.cycle + 12
    fall = done - offset
    rise = fall + RESET_LENGTH
    bench.pulse_reset("core", fall, RESET_LENGTH)
    op = bench.apb_submit(REG["ENG_RETIRE"], True, 1 << victim, at=done - 1)
    await op.event.wait()
    if op.done_cycle != done:
        bench.fail(f"stimulus: retirement done in {op.done_cycle}, wanted "
                   f"{done}")
    still = (running_engines(dut) >> victim) & 1
    await bench.wait_cycle(rise + RESET_GRACE)
    await bench.wait_core_ready()
    await bench.run_cycles(MARGIN)
    retired = await bench.read("ENG_RETIRED")
    status = await bench.read("STATUS")
    taken = (status >> STATUS_BIT["retired"]) & 1
    refused = op.setup_cycle >= fall + FENCE_RISE
    want = (int(refused), 0, int(not refused))
    got = (op.err, retired, taken)
    bench.log.info("engine %d retired %d cycles from the pin falling, "
                   "copy running at completion %d: pslverr %d, ENG_RETIRED "
                   "0x%x, STATUS.retired %d", victim, offset, still, *got)
    if got != want:
        bench.fail(f"ENG_RETIRE of busy engine {victim} done {offset:+d} "
                   f"cycles from the core pin falling: pslverr {op.err}, "
                   f"ENG_RETIRED 0x{retired:x}, STATUS.retired {taken}, "
                   f"expected {want}")

    # the pool is whole again
    await bench.write("STATUS", STATUS_ALL)
    ready = await bench.read("ENG_READY")
    if ready != ENGINE_MASK:
        bench.fail(f"ENG_READY 0x{ready:x} after the core reset")
    fresh = generate(d, 3 * (2 * d) + 1, 0.03, seed=bench.seed + 1)
    bench.send_experiment(fresh, xcfg)
    used = 0
    while bench.syn.busy():
        await bench.run_cycles(4)
        used |= running_engines(dut)
    await bench.drain()
    if bench.sb.tally["experiments"] != 1:
        bench.fail(f"{bench.sb.tally['experiments']} experiments with "
                   "records, expected the one after the reset")
    if ENGINES > 2 and not (used >> victim) & 1:
        bench.fail(f"engine {victim} ran no copy after the core reset")
    status = await bench.read("STATUS")
    if (status >> STATUS_BIT["retired"]) & 1:
        bench.fail("STATUS.retired set after the reset with no retirement")


# =============================================================================
# Builds
# =============================================================================

RETIRE_OFFSETS = [-3, -2, -1, 0, 1, 3, 4, 5]

EDGE_TESTS = [f"test_retire_busy_core_reset/offset={offset}"
              for offset in RETIRE_OFFSETS]

# Tests that fail on the current RTL, with their known issues
KNOWN_ISSUES = {}

BUILDS = TopBuilds("test_top_edges", {
    "dmax3_e2": (3, 2, EDGE_TESTS),
    "dmax5": (5, 4, EDGE_TESTS),
}, known=KNOWN_ISSUES)

globals().update(BUILDS.pytest_functions())
