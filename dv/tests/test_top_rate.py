# =============================================================================
# test_top_rate.py : rounds and restarts offered in every cycle
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sbq_env import (  # noqa: E402
    clear_sticky, generate, new_bench, packets_of, scaled_cfg)
from sbq_top_build import TOP_LONG, TopBuilds  # noqa: E402
from model.record import FLAG_NOT_DECODED  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "3"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "2"))

# fault rate per data and measurement edge
FAULT_RATE = 0.03

# rounds after round 0 at the largest distance of the build, CI and long
DMAX_ROUNDS = 300 if TOP_LONG else 60


# =============================================================================
# Common steps
# =============================================================================

def back_to_back(packets):
    """Packets offered from the first cycle on with no idle cycle."""
    for packet in packets:
        packet.at = 0
        packet.gap = 0.0
    return packets


def check_all_released(bench, closes, label):
    """Every epoch that the model closed has its record checked."""
    checked = {id(ec) for ec, _, _ in bench.sb.checked}
    missing = [ec.name for ec in closes if id(ec) not in checked]
    if missing:
        bench.fail(f"{label}: records never released {missing[:8]} "
                   f"({len(missing)} of {len(closes)})")


def epoch_closes(bench):
    return [e.close for e in bench.events if e.kind == "epoch"]


def not_decoded_share(bench):
    sections = [sec for _, rec, _ in bench.sb.checked for sec in rec.sections]
    late = sum(1 for sec in sections if sec.flags & FLAG_NOT_DECODED)
    return late, len(sections)


# =============================================================================
# Rounds back to back at the smallest window
# =============================================================================

async def rounds_back_to_back(dut, name, salt, d, rounds):
    """C = U = 1 at the least BUDGET and L that keep the configuration
    valid, so that epochs close as fast as admission lets them. A round-0
    packet and `rounds` rounds are offered in every cycle, with no idle
    cycle, then the closing packet. Every record, every section included,
    leaves at exactly T_close + L and equals the model."""
    bench = await new_bench(dut, name, salt)
    bench.sb.allow_not_decoded = True
    xcfg = scaled_cfg(d, c=1, u=1, budget=160, latency=560, w_space=2,
                      w_time=2)
    if not xcfg.valid(D_MAX):
        bench.fail(f"stimulus: configuration {xcfg} not valid")
    await bench.configure(xcfg)
    await bench.write("ENG_EN", (1 << ENGINES) - 1)
    await clear_sticky(bench, irq_en=0)

    exp = generate(d, rounds + 1, FAULT_RATE, seed=bench.seed)
    packets = back_to_back(packets_of(exp, 0, label=f"d{d}"))
    bench.send(packets)
    await bench.drain(limit=200 * (rounds + 1) + 20 * xcfg.latency)

    first = packets[0].accepted[0]
    last = packets[-1].accepted[-1]
    offered = sum(len(p.beats) for p in packets)
    closes = epoch_closes(bench)
    check_all_released(bench, closes, f"d = {d}")
    late, sections = not_decoded_share(bench)
    bench.log.info("%d beats accepted in cycles %d to %d, %d records, "
                   "%d of %d sections not decoded", offered, first, last,
                   len(closes), late, sections)
    if bench.sb.tally["experiments"] != 1:
        bench.fail(f"{bench.sb.tally['experiments']} experiments ended, "
                   "expected 1")
    await bench.check_counters(exact_drop=0)


@cocotb.test()
async def test_rate_d3(dut):
    """A round-0 packet then rounds 1 to 300 at d = 3, back to back."""
    await rounds_back_to_back(dut, "test_rate_d3", 1, 3, 300)


@cocotb.test()
async def test_rate_dmax(dut):
    """The same at the largest distance of the build."""
    await rounds_back_to_back(dut, "test_rate_dmax", 2, D_MAX, DMAX_ROUNDS)


# =============================================================================
# Restarts back to back
# =============================================================================

RESTARTS = 80


@cocotb.test()
@cocotb.parametrize(seed=[0, 1, 2, 3])
async def test_restarts_back_to_back(dut, seed):
    """Round-0 packets of one round each, offered in every cycle and none
    closed, so that every round-0 header aborts the experiment that the
    packet before it started. C = U = 2 at the scaled d = 3 BUDGET and L.
    Every aborted experiment's record, an F window per basis with the abort
    flag, leaves at exactly L after the header that revealed the abort and
    equals the model. The last experiment is never ended, so it has none."""
    bench = await new_bench(dut, f"test_restarts_back_to_back/seed={seed}",
                            10 + seed)
    d = 3
    xcfg = scaled_cfg(d, c=2, u=2)
    await bench.configure(xcfg)
    await clear_sticky(bench, irq_en=0)

    packets = []
    for n in range(RESTARTS):
        exp = generate(d, 1, FAULT_RATE, seed=bench.seed * 100 + n)
        packets += packets_of(exp, 0, closing=False, label=f"restart {n}")
    bench.send(back_to_back(packets))
    await bench.drain(limit=RESTARTS * 400 + 4 * xcfg.latency)

    aborts = [e for e in bench.events if e.kind == "abort"]
    closes = epoch_closes(bench)
    check_all_released(bench, closes, "restarts")
    if len(aborts) != RESTARTS - 1 or len(closes) != RESTARTS - 1:
        bench.fail(f"{len(aborts)} aborts and {len(closes)} records for "
                   f"{RESTARTS} round-0 packets, expected {RESTARTS - 1} "
                   "of each")
    if not all(ec.abort and ec.final for ec in closes):
        bench.fail("a record of a restarted experiment without the abort "
                   "and final flags")
    bench.log.info("%d round-0 packets accepted in cycles %d to %d",
                   RESTARTS, packets[0].accepted[0], packets[-1].accepted[-1])
    await bench.check_counters(exact_drop=0)


# =============================================================================
# Builds
# =============================================================================

# Tests that fail on the current RTL, with their known issues
KNOWN_ISSUES = {}

RESTART_TESTS = [f"test_restarts_back_to_back/seed={seed}"
                 for seed in range(4)]

BUILDS = TopBuilds("test_top_rate", {
    "dmax3_e2": (3, 2, ["test_rate_d3"] + RESTART_TESTS),
    "default": (11, 4, ["test_rate_dmax"]),
}, known=KNOWN_ISSUES)

globals().update(BUILDS.pytest_functions())
