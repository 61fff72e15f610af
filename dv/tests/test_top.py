# =============================================================================
# test_top.py : whole-decoder tests against the reference model
# =============================================================================

import copy
import os
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.handle import Force, Release
from cocotb.triggers import (FallingEdge, ReadOnly, RisingEdge, Timer,
                             ValueChange)
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sbq_env import (  # noqa: E402
    CLOCK_PS, ID_VALUE, REG, RESET_GRACE, STATUS_BIT, Packet, clear_sticky,
    generate, new_bench, packets_of, run_experiments, scaled_cfg)
from sbq_top_build import TopBuilds  # noqa: E402
from model.constants import (  # noqa: E402
    BASIS_X, BASIS_Z, COST_FINISH, COST_START, DISPATCH_SLACK, KIND_A, KIND_B,
    KIND_F, RESET_FENCE, TAIL)
from model.experiment import (  # noqa: E402
    XCfg, epoch_windows, inject_measurement_error, inject_random_errors,
    scaled_rates)
from model.geometry import Geometry  # noqa: E402
from model.noise import detection_layers  # noqa: E402
from model.record import (  # noqa: E402
    FLAG_DUPLICATED, FLAG_MISMATCH, FLAG_NOT_DECODED, FLAG_VOTED,
    logical_flip, record_beats)
from model.structs import Types  # noqa: E402
from model.windows import decode_all, plan  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "11"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "4"))


def distances(*wanted):
    return [d for d in wanted if d <= D_MAX]


def central_plaquette(d, basis):
    geo = Geometry(d, d, basis)
    return min(geo.plaquettes,
               key=lambda ij: (ij[0] - d / 2) ** 2 + (ij[1] - d / 2) ** 2)


def time_chain(exp, basis, first, last):
    """Measurement errors on the central plaquette in rounds first .. last,
    leaving defects at first and last + 1."""
    i, j = central_plaquette(exp.d, basis)
    for rnd in range(first, last + 1):
        inject_measurement_error(exp, rnd, basis, i, j)


def crossing_chain(exp, xcfg, window, boundary):
    """Adds, per basis, the longest measurement-error chain through the
    time edge owned by layer `boundary` that the model decodes as a
    correction of that edge, so the upper crossing mask of `window` (an A
    window name without basis) is set."""
    for basis in (BASIS_X, BASIS_Z):
        for first, last in ((boundary - 2, boundary),
                            (boundary - 1, boundary),
                            (boundary - 1, boundary - 1)):
            trial = copy.deepcopy(exp)
            time_chain(trial, basis, first, last)
            windows = offline(trial, xcfg)
            if windows[f"{window}{'XZ'[basis]}"].result.cross_hi:
                time_chain(exp, basis, first, last)
                break
        else:
            raise AssertionError("stimulus: no chain crosses the boundary")


def offline(exp, xcfg):
    """Every window of an experiment decoded at the full BUDGET."""
    layers = detection_layers(xcfg.d, exp.packets, xcfg.init_basis,
                              xcfg.readout_basis, D_MAX)
    windows = plan(xcfg.d, xcfg.c, xcfg.u, exp.rounds, xcfg.init_basis,
                   xcfg.readout_basis, True, xcfg.w_space, xcfg.w_time,
                   xcfg.budget)
    return {w.name: w for w in decode_all(windows, layers, D_MAX)}


def sections_seen(bench):
    """(epoch close, section) pairs of every record checked so far."""
    out = []
    for ec, rec, _ in bench.sb.checked:
        for sec in rec.sections:
            out.append((ec, sec))
    return out


# =============================================================================
# End to end
# =============================================================================

@cocotb.test()
async def test_d3_end_to_end(dut):
    """d = 3 at the scaled rate, every basis combination, noisy."""
    bench = await new_bench(dut, "test_d3_end_to_end", 1)
    bench.sb.full_limit = True
    items = []
    for n, (init, readout) in enumerate(((BASIS_X, BASIS_X),
                                         (BASIS_Z, BASIS_Z),
                                         (BASIS_X, BASIS_Z))):
        xcfg = scaled_cfg(3, init_basis=init, readout_basis=readout)
        rounds = 13 + 3 * n
        items.append((xcfg, generate(3, rounds, 0.02, seed=bench.seed + n,
                                     init_basis=init,
                                     readout_basis=readout)))
    await run_experiments(bench, items)
    await bench.check_counters()
    assert bench.sb.tally["experiments"] == 3
    assert bench.sb.residual_checked >= 2


@cocotb.test()
async def test_scaled_d5_d7(dut):
    """d = 5 and 7 with rounds back to back at the scaled round period,
    L and BUDGET programmed before round 0."""
    bench = await new_bench(dut, "test_scaled_d5_d7", 2)
    bench.sb.full_limit = True
    items = []
    for n, d in enumerate(distances(5, 7)):
        xcfg = scaled_cfg(d)
        rounds = 3 * 2 * d + 2 + n
        items.append((xcfg, generate(d, rounds, 0.01,
                                     seed=bench.seed + n)))
    await run_experiments(bench, items, gap=0.3)
    await bench.check_counters()
    assert bench.sb.tally["experiments"] == len(items)


@cocotb.test()
async def test_empty_window(dut):
    """No defects at all: every window is empty and still released on its
    cycle, including an F window alone."""
    bench = await new_bench(dut, "test_empty_window", 3)
    bench.sb.full_limit = True
    items = []
    for n, (d, rounds) in enumerate(((3, 14), (3, 4), (5, 12))):
        if d > D_MAX:
            continue
        items.append((scaled_cfg(d), generate(d, rounds, 0.0,
                                              seed=bench.seed + n)))
    await run_experiments(bench, items)
    for ec, sec in sections_seen(bench):
        if sec.data_mask or sec.cross_lo or sec.cross_hi:
            bench.fail(f"{ec.name}: correction in a window with no defect")
    await bench.check_counters()


# =============================================================================
# Window boundaries
# =============================================================================

@cocotb.test()
async def test_chain_across_ab(dut):
    """A measurement-error chain across the upper commit boundary of A_1,
    so its upper crossing mask feeds B_1, in both bases."""
    bench = await new_bench(dut, "test_chain_across_ab", 4)
    bench.sb.full_limit = True
    items = []
    for n, d in enumerate(distances(3, 5)):
        xcfg = scaled_cfg(d)
        period = 2 * d
        rounds = 3 * period + 1
        exp = generate(d, rounds, 0.0, seed=bench.seed + n)
        crossing_chain(exp, xcfg, "A_1", period + d)
        items.append((xcfg, exp))
    await run_experiments(bench, items)
    crossed = [sec for ec, sec in sections_seen(bench)
               if sec.kind == KIND_A and sec.cross_hi]
    if len(crossed) < 2 * len(items):
        bench.fail(f"only {len(crossed)} A sections carry an upper "
                   "crossing")
    await bench.check_counters()


@cocotb.test()
async def test_closing_after_a(dut):
    """Closing packet right after an A window closes, with a chain crossing
    into F: one round period later, and in the very next cycles, where the
    release spacing rule must hold the closing beat."""
    bench = await new_bench(dut, "test_closing_after_a", 5)
    bench.sb.full_limit = True
    for n, d in enumerate(distances(3, 5)):
        for tight in (False, True):
            xcfg = scaled_cfg(d)
            period = 2 * d
            rounds = 2 * period
            exp = generate(d, rounds, 0.0, seed=bench.seed + 2 * n + tight)
            crossing_chain(exp, xcfg, "A_1", period + d)
            await bench.configure(xcfg)
            packets = bench.send_experiment(exp, xcfg)
            if tight:
                # closing packet straight after the last round
                packets[-1].at = packets[-2].at + len(packets[-2].beats)
            await bench.drain()
            if tight:
                closes = bench.sb.checked[-2][0].t_close, \
                    bench.sb.checked[-1][0].t_close
                bench.log.info("A close %d, F close %d", *closes)
                if closes[1] - closes[0] < bench.cfg.R_MAX:
                    bench.fail("release intervals of A_1 and F overlap")
    finals = [rec for ec, rec, _ in bench.sb.checked if ec.final]
    for rec in finals:
        if any(sec.kind != KIND_F for sec in rec.sections):
            bench.fail("final record without F sections")
    await bench.check_counters()


@cocotb.test()
async def test_commit_once(dut):
    """Unusual C and U and experiment lengths at every phase of the window
    scheme: across records every round is committed exactly once."""
    bench = await new_bench(dut, "test_commit_once", 6)
    bench.sb.full_limit = True
    items = []
    shapes = [(3, 1, 2), (3, 3, 1), (5, 2, 5), (5, 5, 3), (7, 4, 6)]
    for n, (d, c, u) in enumerate(shapes):
        if d > D_MAX:
            continue
        period = c + u
        rounds = 2 * period + bench.rng.randrange(period + 1) + 1
        xcfg = scaled_cfg(d, c=c, u=u, init_basis=n & 1,
                          readout_basis=(n >> 1) & 1)
        items.append((xcfg, generate(d, rounds, 0.01, seed=bench.seed + n,
                                     init_basis=n & 1,
                                     readout_basis=(n >> 1) & 1)))
    await run_experiments(bench, items)
    assert bench.sb.tally["experiments"] == len(items)
    await bench.check_counters()


# =============================================================================
# Back to back
# =============================================================================

@cocotb.test()
async def test_back_to_back(dut):
    """Experiments back to back at different distances and L, longer in
    total than several turns of the round ring. A larger L followed by a
    smaller one makes releases of two experiments interleave."""
    bench = await new_bench(dut, "test_back_to_back", 7)
    plan_items = [(7, 1.0, 23), (3, 1.0, 13), (5, 1.5, 25), (3, 2.0, 19),
                  (7, 1.0, 29), (3, 1.0, 17), (5, 1.0, 21), (3, 1.25, 26),
                  (5, 1.0, 31), (3, 1.0, 20)]
    items = []
    total = 0
    for n, (d, scale, rounds) in enumerate(plan_items):
        if d > D_MAX:
            d = 3
        _, latency, _ = scaled_rates(d)
        xcfg = scaled_cfg(d, latency=int(latency * scale) | 1)
        items.append((xcfg, generate(d, rounds, 0.01, seed=bench.seed + n)))
        total += rounds + 1
    wraps = total / bench.cfg.RING_SLOTS
    bench.log.info("%d rounds, %.1f turns of the round ring", total, wraps)
    assert wraps >= 3
    await run_experiments(bench, items)
    assert bench.sb.tally["experiments"] == len(items)
    await bench.check_counters()


# =============================================================================
# Duplication
# =============================================================================

@cocotb.test()
async def test_duplicated_d11(dut):
    """d = 11 at the real rate and 0.1 % noise: at least half of the windows
    run on more than one engine, as the counters show."""
    bench = await new_bench(dut, "test_duplicated_d11", 8)
    bench.sb.full_limit = True
    xcfg = XCfg()
    exp = generate(11, 2 * 22 + 3, 0.001, seed=bench.seed)
    await bench.configure(xcfg)
    bench.send_experiment(exp, xcfg, period=480, gap=0.2)
    await bench.drain()
    got = await bench.check_counters()
    windows = got["CNT_WINDOWS"]
    copies = got["CNT_DUPLICATED"]
    bench.log.info("windows %d, duplicated %d, voted %d", windows,
                   got["CNT_DUPLICATED"], got["CNT_VOTED"])
    if windows != 8 or 2 * copies < windows:
        bench.fail(f"{copies} of {windows} windows ran on two or more "
                   "engines, expected at least half of 8")


# =============================================================================
# Back-pressure
# =============================================================================

@cocotb.test()
async def test_commit_backpressure(dut):
    """Random and long tready stalls on the commit stream: records leave
    late but in order, the late counter counts them, strobes stay on time."""
    bench = await new_bench(dut, "test_commit_backpressure", 9)
    bench.sb.full_limit = True
    d = 5 if D_MAX >= 5 else 3
    xcfg = scaled_cfg(d)
    exp = generate(d, 6 * 2 * d + 3, 0.02, seed=bench.seed)
    await bench.configure(xcfg)
    bench.sink.ready_prob = 0.4
    packets = bench.send_experiment(exp, xcfg)
    # one stall across three releases
    period = scaled_rates(d)[0]
    first_release = packets[2 * d - 1].at + xcfg.latency
    span = 3 * 2 * d * period
    bench.sink.stalls.append((first_release + 2 * d * period - 5,
                              first_release + 2 * d * period + span))
    await bench.drain()
    late = bench.sb.tally["late"]
    if late < 4:
        bench.fail(f"only {late} records were late")
    bench.sink.ready_prob = 1.0
    await bench.check_counters()


# =============================================================================
# Release table admission
# =============================================================================

# Offsets of the closing packet after the tlast beat that fills the release
# table, and the cycles the sink stays stalled after the packet is offered
TABLE_OFFSETS = list(range(1, 17))

# Headers offered at offsets 1 to 8 are all taken in the cycle after that of
# offset 8, and from offset 9 on a header is taken one cycle after its offer.
# CI keeps both sides of that edge and a few offsets further out, and
# make top-long runs the other eight.
TABLE_OFFSETS_CI = [1, 4, 7, 8, 9, 10, 13, 16]
TABLE_HOLD = 120


@cocotb.test()
@cocotb.parametrize(offset=TABLE_OFFSETS)
async def test_release_table_full(dut, offset):
    """d = 3 at the scaled rate with the sink stalled from before the first
    release, so that one record per epoch piles up in the release table
    until the epoch that takes its last free entry closes. The closing
    packet is offered `offset` cycles after that epoch's tlast beat, which
    sweeps its header over the cycles around the reservation (eight of the
    sixteen offsets in CI). The closing
    packet's tlast beat, which fixes its T_close, must wait until the sink
    has let a record go. Once the sink
    resumes, every record must leave intact, in order and equal to the
    model, each strobe exactly L after its close and each record exactly
    as late as the stall made it."""
    bench = await new_bench(dut, f"test_release_table_full/offset={offset}",
                            18)
    bench.sb.full_limit = True
    entries = bench.cfg.REL_ENTRIES
    d = 3
    xcfg = scaled_cfg(d)
    period = scaled_rates(d)[0]
    exp = generate(d, entries * xcfg.period, 0.01, seed=bench.seed)
    await bench.configure(xcfg)
    packets = bench.send_experiment(exp, xcfg, closing=False)
    closing = packets_of(exp, period)[-1]

    # sink stalled from the first release until resumed below
    first_release = packets[xcfg.period - 1].at + xcfg.latency
    stall_from = first_release - 8
    bench.sink.stalls.append((stall_from, 1 << 40))

    # tlast beat of the epoch that takes the last free entry
    last_round = packets[-1]
    await bench.wait_cycle(last_round.at - 2)
    while len(last_round.accepted) < len(last_round.beats):
        await bench.run_cycles(1)
    filled = last_round.accepted[-1]
    closes = [e.close for e in bench.events if e.kind == "epoch"]
    if len(closes) != entries or closes[-1].t_close != filled:
        bench.fail(f"stimulus: {len(closes)} epochs closed, the last in "
                   f"cycle {closes[-1].t_close if closes else None}, "
                   f"expected {entries} with the last in cycle {filled}")

    # closing packet at the offset, sink resumed a while later
    closing.at = filled + offset
    bench.send([closing], start=0)
    resume = closing.at + TABLE_HOLD
    bench.sink.stalls[-1] = (stall_from, resume)
    bench.kick.set()
    while len(closing.accepted) < len(closing.beats):
        await bench.run_cycles(1)
    header, tlast = closing.accepted[0], closing.accepted[-1]
    bench.log.info("release table: last entry taken by the close in cycle "
                   "%d, closing packet offered in %d, header accepted in %d, "
                   "tlast in %d, sink resumed in %d", filled, closing.at,
                   header, tlast, resume)
    if tlast < resume:
        bench.fail(f"closing tlast accepted in cycle {tlast} with all "
                   f"{entries} release entries in use: the records of "
                   f"epochs 0 to {entries - 1} were waiting on the sink, "
                   f"which was stalled until cycle {resume}")
    await bench.drain()

    tally = bench.sb.tally
    if tally["experiments"] != 1 or tally["records"] != entries + 1:
        bench.fail(f"{tally['records']} records checked, expected "
                   f"{entries + 1}")
    if tally["late"] < entries - 1:
        bench.fail(f"stimulus: only {tally['late']} records were held by "
                   "the sink")
    await bench.check_counters()


@cocotb.test()
async def test_time_wrap(dut):
    """Two experiments at different L whose deadlines, releases and spacing
    checks lie on both sides of the point where the 22-bit times of the
    scheduler, ingest and release timer wrap, with the sink stalled across
    that point so that records wait in the release table. The free-running
    cycle counter is set ahead while the block is idle after reset, which
    stands for four million idle cycles; the bench keeps its own cycle
    count for every check."""
    bench = await new_bench(dut, "test_time_wrap", 20)
    wrap = 1 << 22
    await bench.wait_cycle(bench.cycle + 2)
    await FallingEdge(dut.clk_i)
    counter = dut.u_release.cycle_q
    skip = (wrap - 6000) - int(counter.value)
    counter.value = wrap - 6000
    await bench.run_cycles(4)
    bench.log.info("cycle counter set ahead by %d to %d", skip,
                   int(counter.value))
    d = 3
    period = scaled_rates(d)[0]
    first = scaled_cfg(d)
    second = scaled_cfg(d, latency=3 * first.latency + 1)
    items = [(first, generate(d, 4 * first.period + 2, 0.02, seed=bench.seed)),
             (second, generate(d, 3 * second.period + 4, 0.02,
                               seed=bench.seed + 1))]
    # bench cycles of the counter's wrap
    wrap = bench.cycle + (wrap - int(counter.value))
    bench.sink.stalls.append((wrap - 700, wrap + 2500))
    bench.log.info("start in cycle %d, 22-bit wrap in cycle %d", bench.cycle,
                   wrap)
    await run_experiments(bench, items)
    tally = bench.sb.tally
    bench.log.info("tally %s", tally)
    if tally["experiments"] != 2 or tally["late"] == 0:
        bench.fail(f"stimulus: {tally['experiments']} experiments, "
                   f"{tally['late']} late records")
    await bench.check_counters()


RESTART_OFFSETS = [1, 2, 3, 5, 8]


@cocotb.test()
@cocotb.parametrize(offset=RESTART_OFFSETS)
async def test_restart_table_full(dut, offset):
    """As the release-table test, but the beat after the epoch that takes
    the last free release entry is the round-0 header of a new experiment
    with another L. The header reveals an abort of the running experiment,
    so it must wait for a release entry until the sink lets a record go.
    The F record of the aborted experiment leaves at the header's
    acceptance plus the old L, and the new experiment runs at its own L."""
    bench = await new_bench(dut, f"test_restart_table_full/offset={offset}",
                            19)
    bench.sb.full_limit = True
    entries = bench.cfg.REL_ENTRIES
    d = 3
    xcfg = scaled_cfg(d)
    restart_cfg = scaled_cfg(d, latency=2 * xcfg.latency + 1)
    period = scaled_rates(d)[0]
    exp = generate(d, entries * xcfg.period, 0.01, seed=bench.seed)
    restart = generate(d, 2 * xcfg.period + 2, 0.01, seed=bench.seed + 1)
    await bench.configure(xcfg)
    packets = bench.send_experiment(exp, xcfg, closing=False)
    while len(packets[0].accepted) < len(packets[0].beats):
        await bench.run_cycles(4)
    await bench.configure(restart_cfg)

    first_release = packets[xcfg.period - 1].at + xcfg.latency
    stall_from = first_release - 8
    bench.sink.stalls.append((stall_from, 1 << 40))

    last_round = packets[-1]
    await bench.wait_cycle(last_round.at - 2)
    while len(last_round.accepted) < len(last_round.beats):
        await bench.run_cycles(1)
    filled = last_round.accepted[-1]

    restart_packets = packets_of(restart, period, label="restart")
    bench.send(restart_packets, start=filled + offset)
    resume = filled + offset + TABLE_HOLD
    bench.sink.stalls[-1] = (stall_from, resume)
    bench.kick.set()
    header = restart_packets[0]
    while not header.accepted:
        await bench.run_cycles(1)
    bench.log.info("release table: last entry taken in cycle %d, round 0 "
                   "offered in %d, accepted in %d, sink resumed in %d",
                   filled, header.at, header.accepted[0], resume)
    if header.accepted[0] < resume:
        bench.fail(f"round-0 header that aborts the running experiment "
                   f"accepted in cycle {header.accepted[0]} with all "
                   f"{entries} release entries in use until {resume}")
    await bench.drain()

    tally = bench.sb.tally
    want = entries + 1 + len(restart.packets) // restart_cfg.period
    bench.log.info("tally %s", tally)
    if tally["experiments"] != 2 or tally["records"] < want:
        bench.fail(f"{tally['experiments']} experiments and "
                   f"{tally['records']} records checked, expected 2 and "
                   f"at least {want}")
    await bench.check_counters()


# =============================================================================
# Errors
# =============================================================================

def retag(packets):
    for packet in packets:
        packet.tag.clean = False
    return packets


def set_index(packet, index):
    packet.beats[0] = (packet.beats[0] & ~0x7FFF) | index


@cocotb.test()
async def test_abort(dut):
    """Aborts in mid-experiment: round gap, duplicate index, early and
    missing tlast, and a round 0 during an experiment. Each aborted
    experiment leaves an F record with the abort flag; packets after an
    abort are dropped until round 0. A rejected configuration starts no
    experiment."""
    bench = await new_bench(dut, "test_abort", 10)
    d = 3
    xcfg = scaled_cfg(d)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)

    def experiment(n, rounds=16):
        exp = generate(d, rounds, 0.02, seed=bench.seed + n)
        return retag(packets_of(exp, period, label=f"exp{n}"))

    # gap at round 14, two dropped packets
    packets = experiment(0)
    set_index(packets[14], 16)
    bench.send(packets[:17])
    # duplicate index at round 8
    packets = experiment(1)
    set_index(packets[8], 7)
    bench.send(packets[:10], start=bench.syn.queue[-1].at + period)
    # early tlast: round 9 cut to its header
    packets = experiment(2)
    packets[9] = Packet(packets[9].beats[:1], at=packets[9].at,
                        tag=packets[9].tag, label="early tlast")
    bench.send(packets[:11], start=bench.syn.queue[-1].at + period)
    # missing tlast: round 6 one beat too long
    packets = experiment(3)
    packets[6].beats.append(0x5555)
    bench.send(packets[:9], start=bench.syn.queue[-1].at + period)
    # round 0 during an experiment, then that experiment closes normally
    packets = experiment(4, rounds=8)
    restart = experiment(5, rounds=13)
    bench.send(packets[:5] + restart,
               start=bench.syn.queue[-1].at + period)
    for n, packet in enumerate(restart):
        packet.at = packets[4].at + (n + 1) * period
    await bench.drain()
    aborts = [ec for ec, _, _ in bench.sb.checked if ec.abort]
    reasons = sorted(ec.run.abort_reason for ec in aborts)
    bench.log.info("aborts: %s", reasons)
    if len(aborts) != 5:
        bench.fail(f"{len(aborts)} abort records, expected 5: {reasons}")
    await bench.check_counters()
    status = await bench.read("STATUS")
    if not (status >> STATUS_BIT["drop"]) & 1:
        bench.fail("STATUS.drop clear after dropped packets")

    # rejected configuration, then a good experiment
    await bench.configure(scaled_cfg(d, budget=100))
    bench.send(experiment(6, rounds=7))
    await bench.drain()
    status = await bench.read("STATUS")
    if not (status >> STATUS_BIT["reject"]) & 1:
        bench.fail("STATUS.reject clear after a rejected round 0")
    await bench.configure(xcfg)
    bench.send_experiment(generate(d, 9, 0.02, seed=bench.seed + 7), xcfg)
    await bench.drain()
    assert bench.sb.tally["experiments"] == 7


# =============================================================================
# Resets
# =============================================================================

@cocotb.test()
async def test_core_reset(dut):
    """Core reset alone while a record is being sent and a packet is half
    accepted. Registers stay, an access in the first cycle after the reset
    completes, the packet tail offered after it starts no experiment, the
    stream stays held until the engines have scrubbed, and a new experiment
    is decoded exactly."""
    bench = await new_bench(dut, "test_core_reset", 11)
    d = 5 if D_MAX >= 5 else 3
    xcfg = scaled_cfg(d)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    exp = generate(d, 8 * d, 0.02, seed=bench.seed)
    packets = retag(packets_of(exp, period))
    bench.send(packets[:2 * d])
    while not bench.sb.queue:
        await bench.run_cycles(32)
    release = bench.sb.queue[0].release

    # rounds up to the release, then a header whose tail waits
    last = 2 * d + (release - bench.cycle) // period
    more = packets[2 * d:last]
    start = packets[2 * d - 1].at + period
    for n, packet in enumerate(more):
        packet.at = start + n * period
    bench.send(more, start=0)
    victim = packets[last]
    head = Packet(victim.beats[:1], lasts=[0], at=release + 4,
                  tag=victim.tag, label="head")
    tail_beats = [b & ~0xFFFF for b in victim.beats[1:]]
    bench.send([head], start=0)
    bench.sink.stalls.append((release + 3, release + 200))
    fall = release + 12
    bench.pulse_reset("core", fall, 16)
    rise = fall + 16
    await bench.wait_cycle(fall - 1)
    if bench.sink.record is None or not bench.sink.record.beats:
        bench.fail("stimulus: no record in progress at the reset")
    if len(head.accepted) != 1:
        bench.fail("stimulus: packet head not accepted before the reset")

    # first cycle after the reset: an access, the tail and the next round 0
    read_id = bench.apb_submit(REG["ID"], at=rise)
    read_dist = bench.apb_submit(REG["DIST"], at=rise)
    tail = Packet(tail_beats, at=rise, tag=victim.tag, label="tail",
                  markers=[0] * len(tail_beats))
    bench.send([tail], start=0)
    fresh = generate(d, 3 * d + 1, 0.02, seed=bench.seed + 1)
    bench.send_experiment(fresh, xcfg, start=rise + 1)
    await bench.wait_cycle(rise + 1)
    await read_id.event.wait()
    await read_dist.event.wait()
    if read_id.rdata != ID_VALUE or read_dist.rdata != d:
        bench.fail(f"registers after a core reset: ID 0x{read_id.rdata:x}, "
                   f"DIST {read_dist.rdata}")
    busy = await bench.scrub_watch()
    await bench.drain()
    first = tail.accepted[0] if tail.accepted else None
    if first is not None and busy is not None and first <= busy:
        bench.fail(f"beat admitted in cycle {first} while ENG_READY still "
                   f"showed a scrubbing engine in cycle {busy}")
    if first is None or first > rise + bench.scrub_max + 32:
        bench.fail(f"first beat after the reset accepted in cycle {first}, "
                   f"reset rose in {rise}, scrub bound {bench.scrub_max}")
    if bench.sb.tally["experiments"] != 1:
        bench.fail("the packet tail or the cut experiment left a record")
    ready = await bench.read("ENG_READY")
    if ready != (1 << ENGINES) - 1:
        bench.fail(f"ENG_READY 0x{ready:x} after the scrub")


@cocotb.test()
async def test_apb_reset(dut):
    """APB reset alone in mid-traffic: records of the running experiment are
    exact, registers return to reset values, an access in the first cycle
    after the reset completes, and a round 0 offered during the reset waits
    for it and latches the reset values."""
    bench = await new_bench(dut, "test_apb_reset", 12)
    d = 5 if D_MAX >= 5 else 3
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)
    exp = generate(d, 5 * d + 2, 0.02, seed=bench.seed)
    packets = bench.send_experiment(exp, xcfg)
    fall = packets[2 * d].at + 1
    caught = bench.apb_submit(REG["ID"], at=fall - 1)
    bench.pulse_reset("apb", fall, 12)
    rise = fall + 12
    await bench.wait_cycle(rise - 1)
    first = bench.apb_submit(REG["DIST"], at=rise)
    await first.event.wait()
    if caught.rdata != ID_VALUE:
        bench.fail(f"ID read across the APB reset returned "
                   f"0x{caught.rdata:x} (pin fell in cycle {fall}, setup in "
                   f"{caught.setup_cycle}, completed in {caught.done_cycle})")
    default_d = min(11, D_MAX)
    if first.rdata != default_d:
        bench.fail(f"DIST reads {first.rdata} in the first access after an "
                   f"APB reset, expected {default_d} (pin rose in cycle "
                   f"{rise}, setup in {first.setup_cycle}, completed in "
                   f"{first.done_cycle})")
    for name, value in (("LATENCY", 10_560), ("BUDGET", 5_000),
                        ("WINDOW", default_d | (default_d << 8))):
        got = await bench.read(name)
        if got != value:
            bench.fail(f"{name} reads {got} after an APB reset")

    # round 0 offered while the register file is in reset
    while bench.syn.busy():
        await bench.run_cycles(32)
    fall = bench.cycle + 8
    bench.pulse_reset("apb", fall, 16)
    rise = fall + 16
    latched = XCfg(d=default_d, c=default_d, u=default_d)
    second = generate(default_d, 3, 0.005, seed=bench.seed + 1)
    packets = bench.send_experiment(second, latched,
                                    start=fall + RESET_GRACE, period=480)
    await bench.drain()
    runs = bench.stream.runs
    if len(runs) != 2 or runs[1].xcfg != latched:
        bench.fail("second experiment did not latch the reset values")
    header = packets[0].accepted[0]
    if header <= rise + RESET_FENCE:
        bench.fail(f"round 0 accepted in cycle {header}, the APB reset pin "
                   f"rose in {rise}")


@cocotb.test()
async def test_reset_first_cycle(dut):
    """Round 0 offered in the first cycle after a core reset on a large
    build: the stream is held until every engine has scrubbed and the first
    windows still get their full budget."""
    bench = await new_bench(dut, "test_reset_first_cycle", 13)
    bench.sb.full_limit = True
    xcfg = scaled_cfg(3)
    await bench.configure(xcfg)
    fall = bench.cycle + 4
    bench.pulse_reset("core", fall, 10)
    rise = fall + 10
    exp = generate(3, 14, 0.02, seed=bench.seed)
    packets = bench.send_experiment(exp, xcfg, start=rise)
    read = bench.apb_submit(REG["BUDGET"], at=rise)
    await read.event.wait()
    if read.rdata != xcfg.budget:
        bench.fail(f"BUDGET reads {read.rdata} after a core reset")
    busy = await bench.scrub_watch()
    first = packets[0].accepted[0] if packets[0].accepted else None
    if first is not None and busy is not None and first <= busy:
        bench.fail(f"round 0 admitted in cycle {first}, {first - rise} "
                   f"cycles after the reset, while ENG_READY still showed a "
                   f"scrubbing engine in cycle {busy}")
    await bench.drain()
    first = packets[0].accepted[0]
    bench.log.info("round 0 accepted %d cycles after the reset",
                   first - rise)
    if first > rise + bench.scrub_max + 32:
        bench.fail(f"round 0 held {first - rise} cycles, scrub bound "
                   f"{bench.scrub_max}")
    await bench.check_counters()


# =============================================================================
# Engine pool
# =============================================================================

@cocotb.test()
async def test_retire_timing(dut):
    """Software retirement of an engine while the A windows of an epoch run:
    every record still leaves exactly L after its close, and the retired
    engine is reported."""
    bench = await new_bench(dut, "test_retire_timing", 15)
    d = 5 if D_MAX >= 5 else 3
    xcfg = scaled_cfg(d)
    exp = generate(d, 4 * 2 * d + 3, 0.02, seed=bench.seed)
    await bench.configure(xcfg)
    bench.send_experiment(exp, xcfg)
    while len(bench.sb.queue) < 2:
        await bench.run_cycles(32)
    victim = ENGINES - 1
    await bench.wait_cycle(bench.sb.queue[-1].ec.t_close + 24)
    await bench.write("ENG_RETIRE", 1 << victim)
    await bench.drain()
    retired = await bench.read("ENG_RETIRED")
    if retired != 1 << victim:
        bench.fail(f"ENG_RETIRED 0x{retired:x}, expected engine {victim}")
    status = await bench.read("STATUS")
    if not (status >> STATUS_BIT["retired"]) & 1:
        bench.fail("STATUS.retired clear after a retirement")
    await bench.check_counters()


@cocotb.test()
async def test_two_engine_heavy_end(dut):
    """Heavy last windows on few engines, with the closing packet one round
    after the last A close and straight after it: F runs with whatever limit
    is left, is released on time, and matches the model at that limit."""
    bench = await new_bench(dut, "test_two_engine_heavy_end", 16)
    bench.sb.allow_not_decoded = True
    d = 3
    xcfg = scaled_cfg(d)
    for tight in (False, True):
        exp = generate(d, 4 * d, 0.06, seed=bench.seed + tight)
        await bench.configure(xcfg)
        packets = bench.send_experiment(exp, xcfg)
        if tight:
            packets[-1].at = packets[-2].at + len(packets[-2].beats)
        await bench.drain()
    limits = [sec.limit for ec, sec in sections_seen(bench)
              if sec.kind == KIND_F]
    bench.log.info("F limits %s", limits)
    await bench.check_counters()


# =============================================================================
# Overflow
# =============================================================================

@cocotb.test()
async def test_overflow_then_light(dut):
    """A small BUDGET and a burst of errors in the commit region of A_1:
    A_1 overflows and is released on time, and the light B_1 next to it,
    which takes its crossing masks, is checked bit for bit."""
    bench = await new_bench(dut, "test_overflow_then_light", 14)
    bench.sb.full_limit = True
    d = 5 if D_MAX >= 5 else 3
    xcfg = scaled_cfg(d, budget=256)
    period = 2 * d
    chosen = None
    for attempt in range(40):
        exp = generate(d, 3 * period + 1, 0.0, seed=bench.seed + attempt)
        rng = np.random.default_rng(bench.seed + attempt)
        inject_random_errors(exp, rng, period + 1, period + d - 1, 0.06,
                             0.04)
        time_chain(exp, BASIS_X, period + d - 1, period + d - 1)
        windows = offline(exp, xcfg)
        heavy = [w for w in windows.values()
                 if w.name.startswith("A_1") and w.result.overflow]
        light = [w for w in windows.values()
                 if w.name.startswith("B_1") and not w.result.overflow]
        entries = max(w.desc.entries(w.defects) for w in windows.values())
        if heavy and len(light) == 2 and (COST_START + COST_FINISH + DISPATCH_SLACK
                                            + 2 * entries) <= 256:
            chosen = exp
            break
    assert chosen is not None, "stimulus: no seed overflows A_1"
    await bench.configure(xcfg)
    bench.send_experiment(chosen, xcfg)
    await bench.drain()
    runs = {case.name: case for ec, _, pred in bench.sb.checked
            for case in pred.windows}
    over = [name for name, case in runs.items()
            if not case.not_decoded and case.result.overflow]
    if not any(name.startswith("A_1") for name in over):
        bench.fail(f"no A_1 window overflowed: {over}")
    for name in ("B_1X", "B_1Z"):
        case = runs.get(name)
        if case is None or case.not_decoded or case.result.overflow:
            bench.fail(f"{name} was not a light window")
    await bench.check_counters()


# =============================================================================
# Stuck engine
# =============================================================================

STUCK_ENGINE = 2
STUCK_SHARE = {}


class StuckResultBit:
    """Holds one bit of an engine's result_o at 1. The simulator forces a
    whole vector only, so the port is forced to its own value with the bit
    set in every cycle where the engine presents a result, and released
    otherwise; its consumers sample it only then."""

    def __init__(self, dut, engine, bit):
        self.engine = dut.g_engine[engine].u_engine
        self.bit = bit
        self.results = 0
        self.changed = 0
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        valid = self.engine.result_valid_o
        result = self.engine.result_o
        while True:
            await ValueChange(valid)
            if int(valid.value):
                natural = int(result.value)
                result.value = Force(natural | (1 << self.bit))
                self.results += 1
                self.changed += int(not (natural >> self.bit) & 1)
            else:
                result.value = Release()

    async def stop(self):
        self.task.cancel()
        # leave the read-only phase before the release
        await Timer(1, unit="ps")
        self.engine.result_o.value = Release()


def section_spans(windows, d):
    """(first, end) beat positions of each section of a record."""
    dq = (d * d + 63) // 64
    sb = ((d * d - 1) // 2 + 63) // 64
    spans = []
    pos = 2
    for win in windows:
        end = pos + 1 + dq + (2 * sb if win.kind == KIND_A else 0)
        spans.append((pos, end))
        pos = end
    return spans


def watch_retirement(bench, tolerance, seen, counts=("windows",
                                                    "duplicated")):
    """Starts a task that waits for irq_o to rise at a retirement, marks
    its cycle in seen and tolerance, and reads ENG_RETIRED, the counters
    named in counts (CNT_ in upper case) and LAST_ERR into seen."""
    async def watch():
        await RisingEdge(bench.dut.irq_o)
        now = int(get_sim_time(unit="ps"))
        seen["cycle"] = (now - bench.t_start) // CLOCK_PS
        tolerance.retired_at = seen["cycle"]
        seen["retired"] = await bench.read("ENG_RETIRED")
        for name in counts:
            seen[name] = await bench.read(f"CNT_{name.upper()}")
        seen["last_err"] = await bench.read("LAST_ERR")
    return cocotb.start_soon(watch())


class StuckTolerance:
    """Mask differences from the model are accepted in windows that may
    have been decided before the retirement (their epoch closed before it),
    and only in the data and crossing beats of sections that carry the
    mismatch flag or ran on a single copy. Everything else in the record
    must still be exact, and the flips must follow the masks as sent."""

    def __init__(self, bench):
        self.bench = bench
        self.strict = bench.mismatch
        self.retired_at = None
        self.flagged = []
        self.single = []

    def __call__(self, item, obs, pred, problems):
        bench = self.bench
        ec = item.ec
        if self.retired_at is not None and ec.t_close > self.retired_at:
            self.strict(item, obs, pred, problems)
            return
        windows = epoch_windows(ec, bench.d_max)
        d = ec.run.xcfg.d
        expected = record_beats(pred.record)
        beats = obs.beats
        if len(beats) != len(expected):
            self.strict(item, obs, pred, problems)
            return
        wrong = []
        flips = 0
        data_beats = (d * d + 63) // 64
        for n, (first, end) in enumerate(section_spans(windows, d)):
            sec = pred.record.sections[n]
            header = beats[first]
            mask = 0
            for b in range(data_beats):
                mask |= beats[first + 1 + b] << (64 * b)
            geo = Geometry(d, d, sec.basis)
            flips ^= logical_flip(geo, mask) << sec.basis
            if header != expected[first]:
                self.strict(item, obs, pred, problems)
                return
            if beats[first + 1:end] != expected[first + 1:end]:
                wrong.append((n, (header >> 33) & 0x3F))
        stamp_mask = (1 << 48) - 1
        if beats[0] != expected[0] or \
                (beats[1] & stamp_mask) != (expected[1] & stamp_mask) or \
                beats[1] >> 48 != flips or \
                (item.strobe is not None and item.flip != flips):
            self.strict(item, obs, pred, problems)
            return
        for n, flags in wrong:
            name = f"{ec.name} {pred.windows[n].name}"
            if flags & FLAG_MISMATCH:
                self.flagged.append(name)
            elif not flags & (FLAG_DUPLICATED | FLAG_VOTED):
                self.single.append(name)
            else:
                self.strict(item, obs, pred, problems
                            + [f"{name}: copies compared, no mismatch flag"])
                return
            bench.log.info("%s: mask differs from the model before the "
                           "retirement, flags %s", name, f"{flags:06b}")


@cocotb.test()
async def test_stuck_engine(dut):
    """d = 11 at the real rate and 0.1 % noise, with bit 0 of the data mask
    of one engine's result stuck at 1 from the close of epoch 1: the
    checker retires that engine, and no other, within 20 windows, every
    record leaves exactly L after its close, masks agree with the model
    once the engine is retired, and at least half of the windows run
    duplicated."""
    bench = await new_bench(dut, "test_stuck_engine", 17)
    bench.sb.allow_mismatch = True
    tolerance = StuckTolerance(bench)
    bench.mismatch = tolerance
    retire_bit = 1 << STATUS_BIT["retired"]
    xcfg = XCfg()
    await bench.configure(xcfg)
    await clear_sticky(bench, irq_en=retire_bit)

    seen = {}
    watcher = watch_retirement(bench, tolerance, seen)

    # seven epochs, so 20 windows follow the close of epoch 1
    exp = generate(11, 7 * xcfg.period, 0.001, seed=bench.seed)
    bench.send_experiment(exp, xcfg, period=480, gap=0.2)
    while sum(e.kind == "epoch" for e in bench.events) < 2:
        await bench.run_cycles(64)
    cfg = bench.cfg
    stuck = StuckResultBit(dut, STUCK_ENGINE, 2 * cfg.VPL)
    stuck.start()
    forced_at = bench.cycle
    before = await bench.read("CNT_WINDOWS")
    before_duplicated = await bench.read("CNT_DUPLICATED")
    bench.log.info("data mask bit 0 of engine %d stuck at 1 from cycle %d, "
                   "after %d windows (%d duplicated)", STUCK_ENGINE,
                   forced_at, before, before_duplicated)

    await bench.drain()
    await stuck.stop()
    while "cycle" in seen and "last_err" not in seen:
        await bench.run_cycles(16)
    watcher.cancel()
    got = await bench.check_counters()
    retired = await bench.read("ENG_RETIRED")
    status = await bench.read("STATUS")
    bench.log.info("engine results forced %d (bit changed in %d); "
                   "retirement %s; masks off the model before it: %d "
                   "flagged %s, %d single copy %s", stuck.results,
                   stuck.changed, seen, len(tolerance.flagged),
                   tolerance.flagged, len(tolerance.single),
                   tolerance.single)
    windows, duplicated = got["CNT_WINDOWS"], got["CNT_DUPLICATED"]
    bench.log.info("windows %d, duplicated %d, voted %d, mismatched %d",
                   windows, duplicated, got["CNT_VOTED"],
                   got["CNT_MISMATCH"])
    if "cycle" in seen:
        bench.log.info(
            "duplicated windows: %d of %d before the fault, %d of %d from "
            "the fault to the retirement, %d of %d after it",
            before_duplicated, before, seen["duplicated"] - before_duplicated,
            seen["windows"] - before, duplicated - seen["duplicated"],
            windows - seen["windows"])
    if not stuck.changed:
        bench.fail("stimulus: the engine never presented a result whose "
                   "stuck bit differs")
    if "cycle" not in seen:
        bench.fail(f"no retirement reported (ENG_RETIRED 0x{retired:x}, "
                   f"{windows - before} windows after the fault)")
    if seen["retired"] != 1 << STUCK_ENGINE or retired != 1 << STUCK_ENGINE:
        bench.fail(f"ENG_RETIRED 0x{seen['retired']:x} at the retirement "
                   f"and 0x{retired:x} at the end, expected engine "
                   f"{STUCK_ENGINE} alone")
    after = seen["windows"] - before
    bench.log.info("engine %d retired in cycle %d, %d windows after the "
                   "fault", STUCK_ENGINE, seen["cycle"], after)
    if after > 20:
        bench.fail(f"engine retired {after} windows after the fault, "
                   "expected at most 20")
    if not (status >> STATUS_BIT["retired"]) & 1:
        bench.fail("STATUS.retired clear after a retirement")
    strict = [ec for ec, _, _ in bench.sb.checked
              if ec.t_close > seen["cycle"]]
    if len(strict) < 2:
        bench.fail(f"only {len(strict)} records closed after the "
                   "retirement")
    # the duplicated share is judged by the next test
    STUCK_SHARE["windows"] = windows
    STUCK_SHARE["duplicated"] = duplicated




@cocotb.test()
async def test_stuck_engine_share(dut):
    """At 0.1 % noise and d = 11 at least half of the windows of the
    stuck-engine run run duplicated."""
    assert STUCK_SHARE, "test_stuck_engine did not run in this simulation"
    windows, duplicated = STUCK_SHARE["windows"], STUCK_SHARE["duplicated"]
    assert 2 * duplicated >= windows, \
        f"{duplicated} of {windows} windows ran duplicated, expected at least half"

# =============================================================================
# Checker outcomes with faults at the engine ports
# =============================================================================

class EngineFaults:
    """Watches the dispatch and result handshakes of every engine and
    changes results as its rules say. flip_rule(engine, launch) gives bits
    to invert in the result of that launch. hold_rule(engine, launch) hides
    the result with idle_o held low, so the engine looks busy, until
    let_go presents it, changed or marked aborted. A held result presented
    aborted after the window's deadline plays an engine that hangs until
    the scheduler aborts it."""

    def __init__(self, bench, dut):
        self.bench = bench
        self.dut = dut
        types = Types(bench.cfg)
        self.dispatch_t = types["dispatch_t"]
        offsets = types["result_t"].offsets()
        self.bit = {name: 1 << offsets[name][0] for name in
                    ("aborted", "grow_sig", "fuse_check", "data_mask")}
        self.engines = [dut.g_engine[e].u_engine for e in range(ENGINES)]
        self.groups = {}
        self.fields = {}
        self.launches = [[] for _ in range(ENGINES)]
        self.results = [[] for _ in range(ENGINES)]
        self.flip_rule = lambda engine, launch: 0
        self.hold_rule = lambda engine, launch: False
        self.held = {}
        self.forcing = [False] * ENGINES
        self.tasks = []

    def cycle(self):
        now = int(get_sim_time(unit="ps"))
        return (now - self.bench.t_start) // CLOCK_PS + 1

    def start(self):
        for e in range(ENGINES):
            self.tasks.append(cocotb.start_soon(self._dispatch(e)))
            self.tasks.append(cocotb.start_soon(self._result(e)))

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def key(self, launch):
        fields = self.fields[launch]
        return fields["kind"], fields["basis"], fields["win"]

    def after(self, cycle, kind=None, basis=None):
        """Launches after `cycle`, oldest first, of a window kind and
        basis."""
        out = []
        for launch in sorted(self.groups):
            fields = self.fields.get(launch)
            if launch <= cycle or fields is None:
                continue
            if kind is not None and fields["kind"] != kind:
                continue
            if basis is not None and fields["basis"] != basis:
                continue
            out.append(launch)
        return out

    def members(self, launch):
        return [e for e in range(ENGINES) if (self.groups[launch] >> e) & 1]

    async def _dispatch(self, e):
        valid = self.engines[e].dispatch_valid_i
        while True:
            await ValueChange(valid)
            if not int(valid.value):
                continue
            k = self.cycle()
            self.launches[e].append(k)
            self.groups[k] = self.groups.get(k, 0) | (1 << e)
            await ReadOnly()
            word = int(self.engines[e].dispatch_i.value)
            self.fields[k] = self.dispatch_t.unpack(word, nested=False)

    async def _result(self, e):
        eng = self.engines[e]
        valid = eng.result_valid_o
        result = eng.result_o
        while True:
            await ValueChange(valid)
            if self.forcing[e] or not int(valid.value):
                continue
            k = self.cycle()
            launch = self.launches[e][-1] if self.launches[e] else None
            value = int(result.value)
            if launch is not None and self.hold_rule(e, launch):
                self.forcing[e] = True
                valid.value = Force(0)
                eng.idle_o.value = Force(0)
                self.held[e] = (launch, k, value)
                self.bench.log.info("engine %d: result of launch %d held in "
                                    "cycle %d", e, launch, k)
                continue
            self.results[e].append(k)
            flip = self.flip_rule(e, launch) if launch is not None else 0
            if flip:
                result.value = Force(value ^ flip)
                self.bench.log.info("engine %d: result of launch %d in "
                                    "cycle %d changed by 0x%x", e, launch, k,
                                    flip)
                await ValueChange(valid)
                result.value = Release()

    async def wait_held(self, engines, limit=2000):
        bench = self.bench
        deadline = bench.cycle + limit
        while not all(e in self.held for e in engines):
            if bench.cycle > deadline:
                bench.fail(f"stimulus: results of engines {engines} not "
                           f"held within {limit} cycles (held "
                           f"{sorted(self.held)})")
            await bench.run_cycles(1)

    async def wait_launch(self, cycle, kind, basis, limit=2000):
        bench = self.bench
        deadline = bench.cycle + limit
        while not self.after(cycle, kind, basis):
            if bench.cycle > deadline:
                bench.fail(f"stimulus: no launch of kind {kind} basis "
                           f"{'XZ'[basis]} within {limit} cycles of cycle "
                           f"{cycle}")
            await bench.run_cycles(1)
        # every copy of a launch starts in one cycle
        await bench.run_cycles(1)
        return self.after(cycle, kind, basis)[0]

    async def let_go(self, e, flip=0, aborted=False, scrub=8):
        """Presents a held result for one cycle, then keeps idle_o low for
        `scrub` cycles as after a normal result."""
        eng = self.engines[e]
        launch, _, value = self.held.pop(e)
        value ^= flip
        if aborted:
            value |= self.bit["aborted"]
        await FallingEdge(self.dut.clk_i)
        eng.result_o.value = Force(value)
        eng.result_valid_o.value = Force(1)
        self.results[e].append(self.cycle())
        self.bench.log.info("engine %d: result of launch %d presented in "
                            "cycle %d%s%s", e, launch, self.cycle(),
                            f", changed by 0x{flip:x}" if flip else "",
                            ", aborted" if aborted else "")
        await FallingEdge(self.dut.clk_i)
        eng.result_valid_o.value = Force(0)
        for _ in range(scrub):
            await FallingEdge(self.dut.clk_i)
        eng.result_o.value = Release()
        eng.result_valid_o.value = Release()
        eng.idle_o.value = Release()
        await FallingEdge(self.dut.clk_i)
        self.forcing[e] = False


async def fault_bench(dut, name, salt, epochs):
    """d = 5 at the scaled rate and 0.5 % noise, with sticky status and
    counters cleared and the engine ports watched."""
    bench = await new_bench(dut, name, salt)
    d = 5
    xcfg = scaled_cfg(d)
    exp = generate(d, epochs * xcfg.period + 3, 0.005, seed=bench.seed)
    await bench.configure(xcfg)
    await clear_sticky(bench)
    faults = EngineFaults(bench, dut)
    faults.start()
    return bench, faults, xcfg, exp


async def wait_epochs(bench, count, limit=20_000):
    deadline = bench.cycle + limit
    while True:
        closes = [e.close for e in bench.events if e.kind == "epoch"]
        if len(closes) >= count:
            return closes[count - 1]
        if bench.cycle > deadline:
            bench.fail(f"stimulus: fewer than {count} epochs closed")
        await bench.run_cycles(4)


async def set_enabled(bench, mask):
    await bench.write("ENG_EN", mask)
    # one flop to the core, then the next dispatch
    await bench.run_cycles(4)


def section_of(bench, close, kind, basis):
    for ec, rec, _ in bench.sb.checked:
        if ec is close:
            for sec in rec.sections:
                if sec.kind == kind and sec.basis == basis:
                    return sec
    bench.fail(f"no {('A', 'B', 'F')[kind]} {'XZ'[basis]} section checked "
               f"for {close.name}")


# engines of the vote test: the two that take the A windows, the engine
# whose strikes build up, and the fourth
VOTE_PAIR = (0, 1)
VOTE_SUSPECT = 2
VOTE_OTHER = 3

# Cycles from the last result of a window to the checker's verdict and its
# counters, with margin
VERDICT_WAIT = 48

# Cycles after an epoch close by which its A windows have been launched, so
# that a later A launch belongs to the next epoch
A_LAUNCHED = 600


@cocotb.test()
async def test_vote_majority_retired(dut):
    """Three epochs at d = 5 on a four-engine build. At each epoch close only
    engines 0 and 1 are enabled, so A_k X and A_k Z run on one each, and both
    results are held. All engines are then enabled and the A_k Z result
    let go, so B_(k-1) Z becomes ready alone with three idle engines and
    runs on engine 2, engine 3 and the engine of A_k Z. In epoch 1 engine 2
    gives a wrong data mask and is outvoted. In epoch 2 it is outvoted again,
    but only two engines are enabled when the verdict comes, so it keeps
    two lone strikes and is not retired. In epoch 3 engine 2 is right while
    the other two copies are each outvoted at a different stage, so its copy
    is the only one in every majority, and the verdict retires it. The
    window must then run again on the engines left, be decoded, agree with
    the model and leave exactly on L."""
    bench, faults, xcfg, exp = await fault_bench(
        dut, "test_vote_majority_retired", 19, epochs=5)
    bench.sb.allow_mismatch = True
    pair = sum(1 << e for e in VOTE_PAIR)
    suspect, other = VOTE_SUSPECT, VOTE_OTHER
    everyone = (1 << ENGINES) - 1
    await set_enabled(bench, pair)
    bench.send_experiment(exp, xcfg)
    steps = {}

    for step in (1, 2, 3):
        previous = await wait_epochs(bench, step)
        held_from = previous.t_close + A_LAUNCHED

        # A windows of the epoch on the pair, both results held
        faults.hold_rule = lambda e, launch, after=held_from: \
            launch > after and faults.fields[launch]["kind"] == KIND_A
        close = await wait_epochs(bench, step + 1)
        await faults.wait_held(VOTE_PAIR)
        faults.hold_rule = lambda e, launch: False
        basis_of = {e: faults.fields[faults.held[e][0]]["basis"]
                    for e in VOTE_PAIR}
        if sorted(basis_of.values()) != [BASIS_X, BASIS_Z]:
            bench.fail(f"stimulus: A windows of {close.name} ran as "
                       f"{basis_of}, not one basis per engine")
        hold_x = [e for e in VOTE_PAIR if basis_of[e] == BASIS_X][0]
        hold_z = [e for e in VOTE_PAIR if basis_of[e] == BASIS_Z][0]

        # faults of the B_(k-1) Z copies
        target = [None]

        def flips(e, launch, step=step, hold_z=hold_z):
            if launch != target[0]:
                return 0
            if step < 3:
                return faults.bit["data_mask"] if e == suspect else 0
            if e == hold_z:
                return faults.bit["grow_sig"]
            if e == other:
                return faults.bit["data_mask"]
            return 0

        if step == 2:
            faults.hold_rule = lambda e, launch, after=close.t_close: \
                launch > after and faults.fields[launch]["kind"] == KIND_B \
                and faults.fields[launch]["basis"] == BASIS_Z
        await set_enabled(bench, everyone)
        await faults.let_go(hold_z, scrub=2)
        launch = await faults.wait_launch(close.t_close, KIND_B, BASIS_Z)
        target[0] = launch
        faults.flip_rule = flips
        copies = faults.members(launch)
        bench.log.info("%s: B Z launched in cycle %d on engines %s", close.name,
                       launch, copies)
        if sorted(copies) != sorted({hold_z, suspect, other}):
            bench.fail(f"stimulus: B Z of {close.name} launched on engines "
                       f"{copies}, expected {sorted({hold_z, suspect, other})}")

        if step == 2:
            # the verdict comes with two engines enabled
            await faults.wait_held(copies)
            faults.hold_rule = lambda e, launch: False
            await set_enabled(bench, pair)
            for e in copies:
                await faults.let_go(
                    e, flip=faults.bit["data_mask"] if e == suspect else 0)
        while any(not [k for k in faults.results[e] if k > launch]
                  for e in copies):
            await bench.run_cycles(1)
        await bench.run_cycles(VERDICT_WAIT)
        faults.flip_rule = lambda e, launch: 0
        retired = await bench.read("ENG_RETIRED")
        mismatches = await bench.read("CNT_MISMATCH")
        reruns = [k for k in faults.after(launch)
                  if faults.key(k) == faults.key(launch)]
        steps[step] = dict(close=close, launch=launch, copies=copies)
        bench.log.info("step %d: B Z of %s launched in cycle %d on engines "
                       "%s, then ENG_RETIRED 0x%x, CNT_MISMATCH %d, launched "
                       "again %s", step, close.name, launch, copies, retired,
                       mismatches,
                       [(k, faults.members(k)) for k in reruns])
        expect_retired = 1 << suspect if step == 3 else 0
        if retired != expect_retired:
            bench.fail(f"step {step}: ENG_RETIRED 0x{retired:x} after the "
                       f"verdict on B Z of {close.name}, expected "
                       f"0x{expect_retired:x}")
        if step < 3:
            await set_enabled(bench, pair)
        await faults.let_go(hold_x)

    # the window whose only majority copy was retired ran again
    await bench.drain()
    faults.stop()
    last = steps[3]
    launch = last["launch"]
    close = last["close"]
    deadline = close.release - TAIL
    reruns = [k for k in faults.after(launch)
              if faults.key(k) == faults.key(launch) and k < close.release]
    bench.log.info("B Z of %s run again in %s", close.name,
                   [(k, faults.members(k)) for k in reruns])
    if not reruns:
        bench.fail(f"B Z of {close.name} was not run again after the "
                   f"verdict that retired engine {suspect}, the only copy in "
                   f"every majority")
    for k in reruns:
        if suspect in faults.members(k):
            bench.fail(f"B Z of {close.name} run again in cycle {k} on the "
                       f"retired engine {suspect}")
        if k >= deadline:
            bench.fail(f"B Z of {close.name} run again in cycle {k}, at or "
                       f"after its deadline {deadline}")

    # flags: the two outvoting windows, and the window run again
    for step in (1, 2, 3):
        sec = section_of(bench, steps[step]["close"], KIND_B, BASIS_Z)
        want = FLAG_DUPLICATED | FLAG_VOTED | FLAG_MISMATCH if step < 3 \
            else FLAG_DUPLICATED
        bench.log.info("step %d: B Z flags %s limit %d", step,
                       f"{sec.flags:06b}", sec.limit)
        if sec.flags != want:
            bench.fail(f"step {step}: B Z section of "
                       f"{steps[step]['close'].name} flags {sec.flags:06b}, "
                       f"expected {want:06b}")
    got = await bench.check_counters()
    if got["CNT_MISMATCH"] != 2:
        bench.fail(f"CNT_MISMATCH {got['CNT_MISMATCH']}, expected 2: the "
                   "verdict that sends a window back gives no final result "
                   "and is not counted")
    status = await bench.read("STATUS")
    if not (status >> STATUS_BIT["retired"]) & 1:
        bench.fail("STATUS.retired clear after a retirement")


@cocotb.test()
async def test_abort_sendback(dut):
    """Copies lost to a deadline abort, at d = 5 on a four-engine build. An
    engine hangs when its result is held, and answers the scheduler's abort
    at the window's deadline with an aborted result eight cycles later.
    In epoch 1 one copy of a duplicated A window hangs: the window is decoded
    from the other copy and the hung engine gets a lone strike. In epoch 2
    the same engine hangs again in its next duplicated window and is
    retired by its second lone strike. In epoch 3 one copy of a duplicated A
    window hangs while software retires the engine of the other copy after
    its result: no copy is usable, the finished one only because of the
    retirement, so the window is sent back, finds its deadline passed and is
    released not decoded, with the flag carried into its B neighbours. Every
    record leaves exactly on L and agrees with the model."""
    bench, faults, xcfg, exp = await fault_bench(
        dut, "test_abort_sendback", 20, epochs=5)
    bench.sb.allow_not_decoded = True
    bench.sb.allow_lost = True
    bench.send_experiment(exp, xcfg)
    hung_engine = None
    cases = {}

    for step in (1, 2, 3):
        previous = await wait_epochs(bench, step)
        after = previous.t_close + A_LAUNCHED

        # the first duplicated A launch of the epoch that holds the engine
        # to hang (any pair in epoch 1)
        def pick(after=after):
            for launch in faults.after(after, KIND_A):
                members = faults.members(launch)
                if len(members) != 2:
                    continue
                if step == 1 or step == 3 or hung_engine in members:
                    return launch, members
            return None, None

        chosen = {}

        def hold(e, launch):
            if "launch" not in chosen:
                found, members = pick()
                if found is None:
                    return False
                hang = hung_engine if step == 2 else max(members)
                chosen.update(launch=found, members=members, hang=hang)
            return launch == chosen["launch"] and e == chosen["hang"]

        faults.hold_rule = hold
        close = await wait_epochs(bench, step + 1)
        deadline_a = close.release - TAIL - xcfg.budget
        limit = bench.cycle + 1000
        while not chosen or chosen["hang"] not in faults.held:
            if bench.cycle > limit:
                bench.fail(f"stimulus: no duplicated A window of "
                           f"{close.name} with a copy to hang "
                           f"(engine {hung_engine}): launches "
                           f"{[(k, faults.members(k)) for k in faults.after(after)]}")
            await bench.run_cycles(1)
        faults.hold_rule = lambda e, launch: False
        launch, members, hang = chosen["launch"], chosen["members"], \
            chosen["hang"]
        partner = [e for e in members if e != hang][0]
        basis = faults.fields[launch]["basis"]
        bench.log.info("%s: A %s launched in cycle %d on engines %s, engine "
                       "%d hangs, deadline %d", close.name, "XZ"[basis],
                       launch, members, hang, deadline_a)
        if step == 1:
            hung_engine = hang

        # the partner's copy is in, then in epoch 3 software retires it
        limit = bench.cycle + 1000
        while not [k for k in faults.results[partner] if k > launch]:
            if bench.cycle > limit:
                bench.fail(f"stimulus: engine {partner} gave no result")
            await bench.run_cycles(1)
        retired_by_software = None
        if step == 3:
            op = await bench.write("ENG_RETIRE", 1 << partner)
            retired_by_software = op.done_cycle
            if retired_by_software >= deadline_a:
                bench.fail("stimulus: the retirement came after the deadline")

        # the hung engine answers the abort at the deadline
        await bench.wait_cycle(deadline_a + 7)
        await faults.let_go(hang, aborted=True)
        await bench.run_cycles(VERDICT_WAIT)
        retired = await bench.read("ENG_RETIRED")
        cases[step] = dict(close=close, basis=basis, launch=launch,
                           deadline=deadline_a)
        bench.log.info("step %d: A %s of %s launched in cycle %d, engine %d "
                       "hung, engine %d delivered, software retirement in "
                       "cycle %s, then ENG_RETIRED 0x%x", step, "XZ"[basis],
                       close.name, launch, hang, partner,
                       retired_by_software, retired)
        want = {1: 0, 2: 1 << hung_engine,
                3: (1 << hung_engine) | (1 << partner)}[step]
        if retired != want:
            bench.fail(f"step {step}: ENG_RETIRED 0x{retired:x}, expected "
                       f"0x{want:x}")

    await bench.drain()
    faults.stop()
    for step, case in cases.items():
        sec = section_of(bench, case["close"], KIND_A, case["basis"])
        bench.log.info("step %d: A %s of %s flags %s limit %d", step,
                       "XZ"[case["basis"]], case["close"].name,
                       f"{sec.flags:06b}", sec.limit)
        lost = bool(sec.flags & FLAG_NOT_DECODED)
        if lost != (step == 3):
            bench.fail(f"step {step}: A {'XZ'[case['basis']]} section of "
                       f"{case['close'].name} flags {sec.flags:06b}, "
                       f"{'expected' if step == 3 else 'not expected'} "
                       "not decoded")
        if step == 3 and (sec.data_mask or sec.cross_lo or sec.cross_hi):
            bench.fail("window released not decoded with corrections")
        if step == 3 and sec.limit != 0:
            bench.fail(f"window released not decoded with limit {sec.limit}, "
                       "expected 0")
        again = [k for k in faults.after(case["launch"])
                 if faults.key(k) == faults.key(case["launch"])
                 and k < case["close"].release]
        if again and (step < 3 or again[0] >= case["deadline"]):
            bench.fail(f"step {step}: A {'XZ'[case['basis']]} of "
                       f"{case['close'].name} launched again in cycles "
                       f"{again}, deadline {case['deadline']}")
        if sec.flags & (FLAG_VOTED | FLAG_MISMATCH):
            bench.fail(f"step {step}: flags {sec.flags:06b} on a window with "
                       "one usable copy")
    await bench.check_counters()


# =============================================================================
# Stream prediction, without simulation
# =============================================================================

def feed(stream, packets, xcfg, cycle=0):
    events = []
    for packet in packets:
        for n, beat in enumerate(packet):
            cycle += 1
            events += stream.beat(beat, int(n == len(packet) - 1), cycle,
                                  lambda: xcfg)
        cycle += 50
    return events


@pytest.mark.parametrize("shape", [(3, 3, 3, 20, 0, 0), (5, 5, 5, 33, 1, 1),
                                   (5, 2, 5, 30, 0, 1), (7, 4, 6, 40, 1, 0),
                                   (3, 1, 2, 11, 0, 0)])
def test_stream_prediction(shape):
    """Epoch closes and full-budget records from the beat-level predictor
    agree with the model's window scheme decoded in one go."""
    from model.experiment import StreamModel, predict_record
    from model.record import section_from_window
    from model.windows import epochs
    d, c, u, rounds, init, readout = shape
    xcfg = scaled_cfg(d, c=c, u=u, init_basis=init, readout_basis=readout)
    exp = generate(d, rounds, 0.02, seed=5, init_basis=init,
                   readout_basis=readout)
    events = feed(StreamModel(11), exp.packets, xcfg)
    closes = [e.close for e in events if e.kind == "epoch"]
    layers = detection_layers(d, exp.packets, init, readout, 11)
    windows = decode_all(plan(d, c, u, rounds, init, readout, True, 2, 2,
                              xcfg.budget), layers, 11)
    per_epoch = epochs(windows)
    assert [ec.epoch for ec in closes] == list(per_epoch)
    assert closes[-1].final and closes[-1].round_index == rounds
    for ec in closes:
        got = predict_record(ec, 11).record.sections
        want = [section_from_window(w, 11) for w in per_epoch[ec.epoch]]
        assert len(got) == ec.sections == len(want)
        for a, b in zip(got, want):
            assert (a.kind, a.basis, a.first, a.last, a.flags, a.data_mask,
                    a.cross_lo, a.cross_hi) == (
                b.kind, b.basis, b.first, b.last, b.flags, b.data_mask,
                b.cross_lo, b.cross_hi)


def test_stream_errors():
    """Gap, restart and a packet tail after a core reset, as ingest parses
    them."""
    from model.experiment import StreamModel, predict_record
    xcfg = scaled_cfg(3)
    packets = [list(p) for p in generate(3, 16, 0.02, seed=3).packets]
    packets[14][0] = (packets[14][0] & ~0x7FFF) | 16
    stream = StreamModel(11)
    events = feed(stream, packets[:17], xcfg)
    kinds = [e.kind for e in events]
    assert kinds == ["start", "epoch", "epoch", "abort", "epoch", "drop",
                     "drop"]
    ec = events[4].close
    assert ec.final and ec.abort and ec.round_index == 13
    rec = predict_record(ec, 11).record
    assert [(s.kind, s.first, s.last) for s in rec.sections] == \
        [(KIND_F, 9, 13)] * 2
    fresh = generate(3, 5, 0.02, seed=4).packets
    events = feed(stream, fresh[:3] + fresh, xcfg)
    assert [e.kind for e in events] == ["start", "abort", "epoch", "start",
                                        "epoch"]
    stream.reset()
    events = stream.beat(fresh[2][1] & ~0xFFFF, 1, 0, lambda: xcfg)
    assert [e.kind for e in events] == ["length"]


# =============================================================================
# Builds
# =============================================================================

# Tests that fail on the current RTL, with their known issues
KNOWN_ISSUES = {}

BUILDS = TopBuilds("test_top", {
    "default": (11, 4, ["test_d3_end_to_end", "test_duplicated_d11",
                        "test_core_reset",
                        ("test_stuck_engine", "test_stuck_engine_share")]),
    "dmax3_e2": (3, 2, ["test_d3_end_to_end", "test_chain_across_ab",
                        "test_closing_after_a", "test_back_to_back",
                        "test_empty_window", "test_abort", "test_core_reset",
                        "test_two_engine_heavy_end"]
                 + [f"test_release_table_full/offset={offset}"
                    for offset in TABLE_OFFSETS]
                 + [f"test_restart_table_full/offset={offset}"
                    for offset in RESTART_OFFSETS]
                 + ["test_time_wrap"]),
    "dmax5": (5, 4, ["test_scaled_d5_d7", "test_chain_across_ab",
                     "test_closing_after_a", "test_overflow_then_light",
                     "test_commit_once", "test_apb_reset",
                     "test_retire_timing", "test_vote_majority_retired",
                     "test_abort_sendback"]),
    "dmax7": (7, 4, ["test_scaled_d5_d7", "test_back_to_back",
                     "test_commit_backpressure"]),
    "dmax17": (17, 4, ["test_reset_first_cycle"]),
}, known=KNOWN_ISSUES,
   long=[f"test_release_table_full/offset={offset}"
         for offset in TABLE_OFFSETS if offset not in TABLE_OFFSETS_CI])

globals().update(BUILDS.pytest_functions())
