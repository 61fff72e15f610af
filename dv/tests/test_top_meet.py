# =============================================================================
# test_top_meet.py : stream events that meet, at the top ports
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_runner  # noqa: E402
from sbq_env import (  # noqa: E402
    Bench, Packet, base_seed, generate, packets_of, scaled_cfg)
from sbq_top_build import run_top  # noqa: E402
from model.experiment import scaled_rates  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "3"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "2"))


async def new_bench(dut, name, salt):
    seed = base_seed(1) * 1000 + salt
    bench = await Bench.create(dut, seed, name)
    bench.log.info("%s: seed %d, D_MAX %d, %d engines", name, seed, D_MAX,
                   ENGINES)
    return bench


def edited(packets):
    for packet in packets:
        packet.tag.clean = False
    return packets


def abort_records(bench):
    return [ec for ec, _, _ in bench.sb.checked if ec.abort]


# =============================================================================
# Closing packet with a length error
# =============================================================================

@cocotb.test()
async def test_closing_length_error(dut):
    """The closing packet, which would fix the final record, with a length
    error: once cut to its header (tlast early) and once a beat too long
    (tlast missing). Each aborts the experiment at the last round before
    the closing packet, so its F windows leave with the abort flag, L after
    the beat that revealed the error, and the readout layer is not added.
    The scoreboard checks every record against the model at exactly L."""
    bench = await new_bench(dut, "test_closing_length_error", 1)
    d = 3
    xcfg = scaled_cfg(d)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    for n, cut in enumerate((True, False)):
        exp = generate(d, 2 * xcfg.period + 2, 0.02, seed=bench.seed + n)
        packets = edited(packets_of(exp, period, label=f"exp{n}"))
        closing = packets[-1]
        if cut:
            packets[-1] = Packet(closing.beats[:1], at=closing.at,
                                 tag=closing.tag, label="closing, early tlast")
        else:
            closing.beats.append(0x5555)
            closing.label = "closing, missing tlast"
        start = bench.cycle + 4 if n == 0 else \
            bench.syn.queue[-1].at + 2 * period if bench.syn.queue else None
        bench.send(packets, start=start)
        await bench.drain()
    aborts = abort_records(bench)
    reasons = [ec.run.abort_reason for ec in aborts]
    bench.log.info("abort records: %s", reasons)
    if len(aborts) != 2:
        bench.fail(f"{len(aborts)} abort records for two closing packets "
                   f"with a length error: {reasons}")
    if bench.sb.tally["experiments"] != 2:
        bench.fail(f"{bench.sb.tally['experiments']} experiments checked")
    await bench.check_counters(exact_drop=0)


# =============================================================================
# Abort right after an epoch close
# =============================================================================

@cocotb.test()
async def test_abort_after_close(dut):
    """A round gap revealed by the header offered in the cycle after the
    tlast beat that closes an epoch. Both beats fix a release cycle, so the
    spacing rule holds the header until its release interval clears the
    epoch's record. The epoch's record and the F records of the abort leave
    at exactly L after their beats, in that order, and agree with the
    model."""
    bench = await new_bench(dut, "test_abort_after_close", 2)
    d = 3
    xcfg = scaled_cfg(d)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    exp = generate(d, 3 * xcfg.period, 0.02, seed=bench.seed)
    packets = edited(packets_of(exp, period))
    close = 2 * xcfg.period - 1
    gap = packets[close + 1]
    gap.beats[0] = (gap.beats[0] & ~0x7FFF) | (close + 3)
    gap.at = packets[close].at + len(packets[close].beats)
    gap.label = "gap after an epoch close"
    bench.send(packets[:close + 2])
    await bench.drain()
    closed = packets[close].accepted[-1]
    header = gap.accepted[0]
    r_max = bench.cfg.R_MAX
    bench.log.info("epoch closed in %d, gap header offered in %d and "
                   "accepted in %d, R_MAX %d", closed, gap.at, header, r_max)
    if header < closed + 1:
        bench.fail("stimulus: header accepted before the close")
    if header - closed < r_max and header == gap.at:
        bench.fail(f"gap header accepted {header - closed} cycles after the "
                   f"epoch close, within R_MAX {r_max} and without a hold")
    aborts = abort_records(bench)
    if len(aborts) != 1:
        bench.fail(f"{len(aborts)} abort records, expected 1")
    await bench.check_counters(exact_drop=0)


# =============================================================================
# Build
# =============================================================================

TOP_TESTS = ["test_closing_length_error", "test_abort_after_close"]


@pytest.mark.xdist_group(sbq_runner.top_build(3, 2))
def test_top_meet_dmax3_e2():
    run_top("test_top_meet", "meet_dmax3_e2", 3, 2, TOP_TESTS)
