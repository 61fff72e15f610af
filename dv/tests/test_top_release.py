# =============================================================================
# test_top_release.py : corner cases and resets of the release test plan
# =============================================================================

import copy
import os
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_env  # noqa: E402
from sbq_env import (  # noqa: E402
    CLOCK_PS, REG, clear_sticky, generate, packets_of, run_experiments,
    scaled_cfg)
from sbq_top_build import TopBuilds  # noqa: E402
from model.constants import (  # noqa: E402
    BASIS_X, BASIS_Z, KIND_A, TAIL)
from model.experiment import (  # noqa: E402
    dispatch_threshold, inject_random_errors, scaled_rates)
from model.noise import detection_layers  # noqa: E402
from model.record import FLAG_OVERFLOW  # noqa: E402
from test_top import offline, sections_seen, time_chain  # noqa: E402
from test_top_regs import PortWatch, caught_transfers  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "3"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "2"))


def distances(*wanted):
    return [d for d in wanted if d <= D_MAX]


# =============================================================================
# Syndrome stream holds
# =============================================================================

class HoldWatch:
    """Checks every cycle in which a syndrome beat is offered and not
    accepted against the admission rules. A header may be held for many
    reasons and is only counted. Any other beat may be held only when it
    fixes a T_close and, in that cycle, its release interval overlaps a
    pending release, the release entry count is zero or ingest already
    holds REL_ENTRIES releases that have not started. Cycles from a core
    reset pin falling until the scrub bound after it rises are left out,
    because ingest waits for the scrub there."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.ends = []
        self.unexplained = []
        self.counts = dict(header=0, spacing=0, credit=0, table=0)
        complete = bench.sb.complete

        def keep(item, obs):
            complete(item, obs)
            self.ends.append(obs.end)

        bench.sb.complete = keep
        self.task = cocotb.start_soon(self._run())

    def _cycle(self):
        now = int(get_sim_time(unit="ps"))
        return (now - self.bench.t_start) // CLOCK_PS

    def _fixes(self, stream, packet, index):
        """The offered beat is not a header: whether it fixes a T_close."""
        run = stream.run
        if run is None or stream.skipping:
            return False
        last = packet.last(index)
        position = len(stream.current)
        if last and position < stream.expect - 1:
            return True
        if position == stream.expect - 1 and not last:
            return True
        if not last:
            return False
        if stream.kind == "closing":
            return True
        return stream.kind == "round" and \
            (len(run.packets) + 1) % run.xcfg.period == 0

    def _judge(self, k):
        bench = self.bench
        stream = bench.stream
        syn = bench.syn
        if syn.packet is None:
            return
        if not stream.in_packet:
            self.counts["header"] += 1
            return
        label = f"{syn.packet.label} beat {syn.index}"
        if not self._fixes(stream, syn.packet, syn.index):
            self.unexplained.append((k, label, "fixes no T_close"))
            return
        fall = bench.last_fall["core"]
        closes = [e.close for e in bench.events
                  if e.kind == "epoch" and e.cycle > fall]
        releases = [ec.release for ec in closes if ec.release > k]
        release = k + stream.run.xcfg.latency
        gap = bench.cfg.REL_GAP
        entries = bench.cfg.REL_ENTRIES
        if any(abs(release - r) < gap for r in releases):
            self.counts["spacing"] += 1
            return
        taken = sum(1 for ec in closes if ec.t_close < k)
        returned = sum(1 for end in self.ends if fall < end <= k - 2)
        if entries - taken + returned <= 0:
            self.counts["credit"] += 1
            return
        if len(releases) >= entries:
            self.counts["table"] += 1
            return
        self.unexplained.append(
            (k, label, f"release {release}, pending {releases}, count "
             f"{entries - taken + returned}"))

    async def _run(self):
        dut = self.dut
        bench = self.bench
        falling = FallingEdge(dut.clk_i)
        read_only = ReadOnly()
        while True:
            await falling
            k = self._cycle()
            await read_only
            if not int(dut.s_axis_syn_tvalid.value) or \
                    int(dut.s_axis_syn_tready.value):
                continue
            rise = bench.last_rise["core"]
            if not int(dut.rst_ni.value) or rise is None or \
                    k <= rise + bench.scrub_max + 64 or \
                    bench.pin_level["core"] == 0:
                continue
            self._judge(k)

    def check(self):
        bench = self.bench
        bench.log.info("held syndrome cycles: %s", self.counts)
        if self.unexplained:
            bench.fail(f"{len(self.unexplained)} cycles held a syndrome "
                       f"beat that no admission rule holds, first "
                       f"{self.unexplained[:4]}")


async def new_bench(dut, name, salt, watch=False, holds=False):
    bench = await sbq_env.new_bench(dut, name, salt)
    if watch:
        bench.watch = PortWatch(bench)
    bench.holds = HoldWatch(bench) if holds else None
    return bench


def section_named(bench, name):
    """The released section of a window named as the model names it
    ("B_1X"), with its epoch close."""
    for ec, rec, pred in bench.sb.checked:
        for n, case in enumerate(pred.windows):
            if case.name == name:
                return ec, rec.sections[n], case
    bench.fail(f"no section of window {name} was checked")


# =============================================================================
# Chain across the lower boundary of an A window
# =============================================================================

def lower_crossing_chain(exp, xcfg, window, boundary):
    """Adds, per basis, a measurement-error chain through the time edge
    owned by layer `boundary` that the model decodes as a correction of
    that edge in `window` (an A window name without basis), so its lower
    crossing mask is set and reaches the B window below."""
    for basis in (BASIS_X, BASIS_Z):
        for first, last in ((boundary - 1, boundary - 1),
                            (boundary - 1, boundary),
                            (boundary - 2, boundary - 1)):
            trial = copy.deepcopy(exp)
            time_chain(trial, basis, first, last)
            if offline(trial, xcfg)[f"{window}{'XZ'[basis]}"] \
                    .result.cross_lo:
                time_chain(exp, basis, first, last)
                break
        else:
            raise AssertionError("stimulus: no chain crosses the boundary")


@cocotb.test()
async def test_chain_across_ba(dut):
    """A measurement-error chain across the lower commit boundary of A_2
    in both bases, so the lower crossing mask of A_2 becomes the upper
    artificial defects of B_1, which is checked bit for bit."""
    bench = await new_bench(dut, "test_chain_across_ba", 1)
    bench.sb.full_limit = True
    items = []
    for n, d in enumerate(distances(3, 5)):
        xcfg = scaled_cfg(d)
        period = 2 * d
        exp = generate(d, 3 * period + 1, 0.0, seed=bench.seed + n)
        lower_crossing_chain(exp, xcfg, "A_2", 2 * period)
        items.append((xcfg, exp))
    for xcfg, exp in items:
        await bench.configure(xcfg)
        bench.send_experiment(exp, xcfg)
        await bench.drain()
    crossed = [(ec, sec) for ec, sec in sections_seen(bench)
               if sec.kind == KIND_A and sec.cross_lo]
    if len(crossed) < 2 * len(items):
        bench.fail(f"only {len(crossed)} A sections carry a lower crossing, "
                   f"expected {2 * len(items)}")
    for ec, sec in crossed:
        if ec.epoch != 2:
            bench.fail(f"{ec.name}: lower crossing outside A_2")
    await bench.check_counters()


# =============================================================================
# Empty windows beside busy ones
# =============================================================================

@cocotb.test()
async def test_empty_beside_busy(dut):
    """Errors in basis Z only, in the first two epochs: every X window is
    empty and shares its records with decoded Z windows, and the later
    epochs are empty in both bases. Every empty window is released on its
    cycle with no correction."""
    bench = await new_bench(dut, "test_empty_beside_busy", 2)
    bench.sb.full_limit = True
    items = []
    for n, d in enumerate(distances(3, 5)):
        xcfg = scaled_cfg(d)
        period = 2 * d
        exp = generate(d, 4 * period + 2, 0.0, seed=bench.seed + n)
        time_chain(exp, BASIS_Z, 1, 1)
        time_chain(exp, BASIS_Z, d, d + 1)
        time_chain(exp, BASIS_Z, period + d - 1, period + d - 1)
        layers = detection_layers(d, exp.packets, xcfg.init_basis,
                                  xcfg.readout_basis, D_MAX)
        if any(layers[BASIS_X]) or not any(layers[BASIS_Z]):
            bench.fail("stimulus: defects in X or none in Z")
        items.append((xcfg, exp))
    for xcfg, exp in items:
        await bench.configure(xcfg)
        bench.send_experiment(exp, xcfg)
        await bench.drain()
    busy = 0
    both_empty = 0
    for ec, rec, _ in bench.sb.checked:
        empty = 0
        for sec in rec.sections:
            marks = sec.data_mask | sec.cross_lo | sec.cross_hi
            if sec.basis == BASIS_X and marks:
                bench.fail(f"{ec.name}: correction in an empty X window")
            busy += int(sec.basis == BASIS_Z and bool(marks))
            empty += int(not marks)
        both_empty += int(empty == len(rec.sections))
    if not busy or not both_empty:
        bench.fail(f"stimulus: {busy} corrected Z sections, {both_empty} "
                   "records with no correction at all")
    await bench.check_counters()


# =============================================================================
# Overflow window followed by light ones on two engines
# =============================================================================

OVERFLOW_BUDGET = 256


def overflow_case(seed, xcfg):
    """An experiment whose A_1 overflows at the given BUDGET in one basis
    and hands a crossing mask to its light B_1 neighbour, with every
    window above the dispatch threshold and the windows of the later
    epochs light. None when the seed gives none."""
    d = xcfg.d
    period = xcfg.period
    exp = generate(d, 3 * period + 1, 0.0, seed=seed)
    rng = np.random.default_rng(seed)
    inject_random_errors(exp, rng, period, period + d - 1, 0.12, 0.06)
    windows = offline(exp, xcfg)
    if max(dispatch_threshold(w.desc.entries(w.defects))
           for w in windows.values()) > xcfg.budget:
        return None
    later = [w for name, w in windows.items()
             if name.startswith(("A_2", "F"))]
    if any(w.result.overflow for w in later):
        return None
    wide = offline(exp, scaled_cfg(d, budget=scaled_rates(d)[2]))
    for basis in "XZ":
        heavy = windows[f"A_1{basis}"].result
        light = windows[f"B_1{basis}"].result
        if not heavy.overflow or light.overflow:
            continue
        lost = heavy.cross_hi != wide[f"A_1{basis}"].result.cross_hi
        if heavy.cross_hi or lost:
            return exp, basis
    return None


@cocotb.test()
async def test_overflow_then_light_pair(dut):
    """d = 3 on the two-engine build with BUDGET 256: A_1 overflows in one
    basis while its upper crossing mask is set or differs from the one at
    the full scaled BUDGET, and the light B_1 of that basis takes it. With
    two engines the engines of the overflow window run the light windows
    after it. The overflow window is released on time and flagged, B_1
    carries the overflow flag of its A neighbour, and both agree with the
    model bit for bit, as do the later light windows."""
    bench = await new_bench(dut, "test_overflow_then_light_pair", 3)
    bench.sb.full_limit = True
    d = 3
    xcfg = scaled_cfg(d, budget=OVERFLOW_BUDGET)
    chosen = None
    for attempt in range(200):
        chosen = overflow_case(bench.seed + attempt, xcfg)
        if chosen is not None:
            break
    if chosen is None:
        bench.fail("stimulus: no seed overflows A_1 with a crossing mask")
    exp, basis = chosen
    await bench.configure(xcfg)
    bench.send_experiment(exp, xcfg)
    await bench.drain()

    _, heavy, heavy_case = section_named(bench, f"A_1{basis}")
    _, light, light_case = section_named(bench, f"B_1{basis}")
    bench.log.info("A_1%s flags %s, B_1%s flags %s", basis,
                   f"{heavy.flags:06b}", basis, f"{light.flags:06b}")
    if heavy_case.not_decoded or not heavy_case.result.overflow or \
            not heavy.flags & FLAG_OVERFLOW:
        bench.fail(f"A_1{basis} was not released as an overflow window")
    if light_case.not_decoded or light_case.result.overflow:
        bench.fail(f"B_1{basis} was not a light window")
    if not light.flags & FLAG_OVERFLOW:
        bench.fail(f"B_1{basis} flags {light.flags:06b} do not carry the "
                   "overflow flag of A_1")
    later = [case for _, _, pred in bench.sb.checked for case in pred.windows
             if case.name.startswith(("A_2", "B_2", "F"))]
    if not later or any(case.not_decoded or case.result.overflow
                        for case in later):
        bench.fail("stimulus: the windows after B_1 are not all light")
    await bench.check_counters()


# =============================================================================
# Back to back with no idle cycle between experiments
# =============================================================================

# (d, rounds, L or None, delta): with L None, L is chosen so that the
# first epoch of the experiment would be released `delta` cycles after the
# final record of the one before, were its closing beat accepted when first
# offered
TIGHT_PLAN = [(5, 23, 2800, None), (3, 13, None, 0), (5, 21, 2400, None),
              (3, 13, None, 5)]


def first_close_gap(xcfg):
    """Cycles from the closing tlast of the previous experiment to the
    tlast of round P - 1 of this one, with its round 0 header in the next
    cycle and rounds one scaled period apart."""
    period = scaled_rates(xcfg.d)[0]
    return (xcfg.period - 1) * period + 1


@cocotb.test()
async def test_back_to_back_tight(dut):
    """Experiments at d = 5 and 3 back to back at the scaled round period,
    each round 0 offered in the cycle after the closing tlast of the one
    before. The configuration of the next experiment is written while the
    one before runs. Twice a smaller L puts the first release of the next
    experiment onto the final release of the one before, so the closing
    beat of its first epoch must be held for the release spacing. Every
    record agrees with the model and leaves exactly L after its close."""
    bench = await new_bench(dut, "test_back_to_back_tight", 4, holds=True)
    bench.sb.full_limit = True
    if D_MAX < 5:
        bench.fail("stimulus: this test needs D_MAX 5 or more")
    previous = None
    targets = []
    sent = []
    for n, (d, rounds, latency, delta) in enumerate(TIGHT_PLAN):
        base = scaled_cfg(d)
        if latency is None:
            latency = previous[0].latency - first_close_gap(base) + delta
        xcfg = scaled_cfg(d, latency=latency)
        if not xcfg.valid(D_MAX):
            bench.fail(f"stimulus: configuration {xcfg} not valid")
        exp = generate(d, rounds, 0.01, seed=bench.seed + n)
        if previous is not None:
            round0 = previous[1][0]
            while len(round0.accepted) < len(round0.beats):
                await bench.run_cycles(16)
        await bench.configure(xcfg)
        if previous is None:
            packets = bench.send_experiment(exp, xcfg)
        else:
            closing = previous[1][-1]
            if bench.cycle + 8 > closing.at:
                bench.fail("stimulus: configuration written too late")
            packets = packets_of(exp, scaled_rates(d)[0])
            bench.send(packets, start=closing.at + 1)
            if delta is not None:
                targets.append((n, previous[1], packets, xcfg))
        sent.append(packets)
        previous = (xcfg, packets)
    await bench.drain()

    # runs back to back, and the spacing the targets needed
    runs = bench.stream.runs
    if len(runs) != len(TIGHT_PLAN):
        bench.fail(f"{len(runs)} experiments started, expected "
                   f"{len(TIGHT_PLAN)}")
    for n in range(1, len(sent)):
        idle = sent[n][0].accepted[0] - sent[n - 1][-1].accepted[-1] - 1
        bench.log.info("experiment %d: round 0 header %d cycles after the "
                       "closing tlast before it", n, idle)
    gap = bench.cfg.REL_GAP
    held = 0
    for n, before, packets, xcfg in targets:
        final = before[-1].accepted[-1] + runs[n - 1].xcfg.latency
        closer = packets[xcfg.period - 1]
        offered = closer.accepted[-2] + 1
        accepted = closer.accepted[-1]
        overlap = abs(offered + xcfg.latency - final) < gap
        bench.log.info("experiment %d: epoch 0 close offered in %d, "
                       "accepted in %d, release %d against the final "
                       "release %d before it", n, offered, accepted,
                       accepted + xcfg.latency, final)
        held += int(overlap)
    if not held:
        bench.fail("stimulus: no first release of an experiment would have "
                   "overlapped the final release of the one before")
    await bench.check_counters()
    bench.holds.check()


# =============================================================================
# Core reset with the release table full
# =============================================================================

TABLE_RESET_LENGTH = 16
TABLE_OFFSET = 6
TABLE_HOLD = 120


async def fill_table(bench, xcfg, exp, stall_from=None):
    """Sends an experiment of REL_ENTRIES epochs without its closing packet
    with the sink stalled from before its first release, and waits for the
    last epoch close. Returns the closing packet, the cycle of that close
    and the start of the stall."""
    entries = bench.cfg.REL_ENTRIES
    period = scaled_rates(xcfg.d)[0]
    packets = bench.send_experiment(exp, xcfg, closing=False)
    closing = packets_of(exp, period)[-1]
    if stall_from is None:
        stall_from = packets[xcfg.period - 1].at + xcfg.latency - 8
        bench.sink.stalls.append((stall_from, 1 << 40))
        bench.kick.set()
    last_round = packets[-1]
    limit = last_round.at + 4 * period
    while len(last_round.accepted) < len(last_round.beats):
        if bench.cycle > limit:
            bench.fail(f"the round that closes epoch {entries - 1} was not "
                       f"accepted by cycle {limit} with the sink stalled "
                       f"from cycle {stall_from}: {len(last_round.accepted)} "
                       f"of its {len(last_round.beats)} beats")
        await bench.run_cycles(1)
    filled = last_round.accepted[-1]
    run = bench.stream.runs[-1]
    if len(run.closes) != entries or run.closes[-1].t_close != filled:
        bench.fail(f"stimulus: {len(run.closes)} epochs closed, expected "
                   f"{entries} with the last in cycle {filled}")
    return closing, filled, stall_from


@cocotb.test()
async def test_core_reset_table_full(dut):
    """d = 3 on the two-engine build with the commit sink stalled, so one
    record per epoch waits until every release entry is in use and the
    closing beat of the experiment is held for want of one. A core reset
    comes during that hold, with an APB read in the first cycle after it.
    The streams and the strobe stay low in every cycle of the pin, the held
    beat is parsed as a header after the scrub, and none of the cut records
    is presented. A second experiment with the sink still stalled must then
    find every release entry free again: its REL_ENTRIES epoch closes are
    accepted while no record can leave, its closing beat waits until the
    sink takes a record, and every record leaves intact, in order, equal
    to the model and on L."""
    bench = await new_bench(dut, "test_core_reset_table_full", 5,
                            watch=True, holds=True)
    bench.sb.full_limit = True
    entries = bench.cfg.REL_ENTRIES
    d = 3
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)

    # table full, closing beat held
    first = generate(d, entries * xcfg.period, 0.01, seed=bench.seed)
    closing, filled, stall_from = await fill_table(bench, xcfg, first)
    closing.at = filled + TABLE_OFFSET
    bench.send([closing], start=0)
    await bench.wait_cycle(closing.at + 60)
    bench.log.info("closing packet offered in cycle %d, beats accepted in "
                   "%s before the reset", closing.at, closing.accepted)
    if len(closing.accepted) == len(closing.beats):
        bench.fail(f"closing tlast accepted in cycle {closing.accepted[-1]} "
                   f"with all {entries} release entries in use and the sink "
                   f"stalled since cycle {stall_from}")

    # core reset during the hold, then a read in the first cycle after it
    fall = bench.cycle + 4
    rise = fall + TABLE_RESET_LENGTH
    bench.pulse_reset("core", fall, TABLE_RESET_LENGTH)
    await bench.wait_cycle(rise - 2)
    read = bench.apb_submit(REG["LATENCY"], at=rise)
    await read.event.wait()
    if read.setup_cycle != rise or read.done_cycle != rise + 1 or \
            read.rdata != xcfg.latency:
        bench.fail(f"LATENCY read set up in {read.setup_cycle}, done in "
                   f"{read.done_cycle}, 0x{read.rdata:x}, the core reset pin "
                   f"rose in {rise}")
    busy = await bench.scrub_watch()
    limit = bench.cycle + 200
    while len(closing.accepted) < len(closing.beats):
        if bench.cycle > limit:
            bench.fail("the beat held across the core reset was not "
                       "accepted after the scrub")
        await bench.run_cycles(1)
    after = closing.accepted[-1]
    if after <= rise or (busy is not None and after <= busy):
        bench.fail(f"held beat accepted in cycle {after}, the pin rose in "
                   f"{rise}, ENG_READY showed a scrub in cycle {busy}")
    await bench.run_cycles(64)
    if len(bench.stream.runs) != 1 or bench.sb.tally["records"]:
        bench.fail(f"{len(bench.stream.runs)} experiments and "
                   f"{bench.sb.tally['records']} records after the reset "
                   "cut the first one")
    await clear_sticky(bench)

    # every entry free again, with the sink still stalled
    second = generate(d, entries * xcfg.period, 0.01, seed=bench.seed + 1)
    closing, filled, _ = await fill_table(bench, xcfg, second, stall_from)
    closing.at = filled + TABLE_OFFSET
    bench.send([closing], start=0)
    resume = closing.at + TABLE_HOLD
    bench.sink.stalls[-1] = (stall_from, resume)
    bench.kick.set()
    while len(closing.accepted) < len(closing.beats):
        await bench.run_cycles(1)
    tlast = closing.accepted[-1]
    bench.log.info("second experiment: last entry taken in cycle %d, "
                   "closing tlast accepted in %d, sink resumed in %d",
                   filled, tlast, resume)
    if tlast < resume:
        bench.fail(f"closing tlast accepted in cycle {tlast} with all "
                   f"{entries} release entries in use and the sink stalled "
                   f"until cycle {resume}")
    await bench.drain()
    tally = bench.sb.tally
    if tally["records"] != entries + 1 or tally["experiments"] != 1:
        bench.fail(f"{tally['records']} records of {tally['experiments']} "
                   f"experiments after the reset, expected {entries + 1} of "
                   "one")
    if tally["late"] < entries - 1:
        bench.fail(f"stimulus: only {tally['late']} records were held by "
                   "the sink")
    await bench.check_counters()
    bench.watch.check_live()
    bench.holds.check()


# =============================================================================
# Holds under back-pressure
# =============================================================================

@cocotb.test()
async def test_holds_explained(dut):
    """Three experiments back to back at the scaled round period with L
    doubled, plain and one and a half times, random idle cycles on the
    syndrome stream, a commit sink ready in half of the cycles and one
    stall of ten epochs, so that the release entries run out. Every cycle
    in which a beat other than a header is held must be explained by the
    release spacing or the release entries, and every record is on L and
    equal to the model."""
    bench = await new_bench(dut, "test_holds_explained", 6, holds=True)
    bench.sb.full_limit = True
    d = 5 if D_MAX >= 5 else 3
    period, latency, _ = scaled_rates(d)
    items = []
    for n, scale in enumerate((2.0, 1.0, 1.5)):
        xcfg = scaled_cfg(d, latency=int(latency * scale))
        exp = generate(d, 9 * xcfg.period + 2 + n, 0.02, seed=bench.seed + n)
        items.append((xcfg, exp))
    epoch = 2 * d * period
    stall = bench.cycle + epoch + 2 * latency
    bench.sink.ready_prob = 0.5
    bench.sink.stalls.append((stall, stall + 10 * epoch))
    await run_experiments(bench, items, gap=0.3)
    bench.sink.ready_prob = 1.0
    counts = bench.holds.counts
    if not counts["credit"]:
        bench.fail(f"stimulus: no beat held for a release entry ({counts})")
    if bench.sb.tally["late"] < bench.cfg.REL_ENTRIES:
        bench.fail(f"stimulus: only {bench.sb.tally['late']} late records")
    await bench.check_counters()
    bench.holds.check()


# =============================================================================
# Restart at another distance
# =============================================================================

# (d, L or None for the scaled L, round at which the next experiment's
# round 0 comes, or None to let the experiment close)
RESTART_PLAN = [(5, None, 15), (3, 1200, 8), (5, None, None)]


@cocotb.test()
async def test_restart_other_distance(dut):
    """A d = 5 experiment is cut after 15 rounds by the round 0 of a d = 3
    experiment, whose configuration was written while the first one ran,
    and that one is cut after 8 rounds by the round 0 of a d = 5 experiment
    that closes normally. Each round 0 aborts the running experiment, whose
    F windows keep its own distance and are released L after that header,
    and starts the next one at its own distance. The smaller L of the d = 3
    experiment puts its first release onto the abort release before it.
    Every record agrees with the model and leaves exactly on L."""
    bench = await new_bench(dut, "test_restart_other_distance", 7,
                            holds=True)
    bench.sb.full_limit = True
    if D_MAX < 5:
        bench.fail("stimulus: this test needs D_MAX 5 or more")
    previous = None
    for n, (d, latency, cut) in enumerate(RESTART_PLAN):
        xcfg = scaled_cfg(d) if latency is None else \
            scaled_cfg(d, latency=latency)
        period = scaled_rates(d)[0]
        rounds = cut if cut is not None else 2 * xcfg.period + 3
        exp = generate(d, rounds, 0.01, seed=bench.seed + n)
        packets = packets_of(exp, period, closing=cut is None,
                             label=f"exp{n}")
        if previous is not None:
            while len(previous[0].accepted) < len(previous[0].beats):
                await bench.run_cycles(16)
        await bench.configure(xcfg)
        if previous is None:
            bench.send(packets)
        else:
            start = previous[-1].at + scaled_rates(
                RESTART_PLAN[n - 1][0])[0]
            if bench.cycle + 8 > start:
                bench.fail("stimulus: configuration written too late")
            bench.send(packets, start=start)
        previous = packets
    await bench.drain()

    runs = bench.stream.runs
    shape = [(run.xcfg.d, run.state, run.abort_reason) for run in runs]
    want = [(5, "aborted", "restart"), (3, "aborted", "restart"),
            (5, "closed", "")]
    if shape != want:
        bench.fail(f"experiments {shape}, expected {want}")
    finals = [ec for ec, _, _ in bench.sb.checked if ec.final]
    if [(ec.run.number, ec.abort) for ec in finals] != \
            [(0, True), (1, True), (2, False)]:
        bench.fail("final records "
                   f"{[(ec.name, ec.abort) for ec in finals]}")
    bench.log.info("held syndrome cycles %s", bench.holds.counts)
    if not bench.holds.counts["spacing"]:
        bench.fail("stimulus: no closing beat of the d = 3 experiment was "
                   "held for the abort release before it")
    await bench.check_counters()
    bench.holds.check()


# =============================================================================
# Shortest reset pulses
# =============================================================================

RESET_PULSE_MIN = 8


@cocotb.test()
async def test_reset_minimum_pulse(dut):
    """Each reset pin low for the specified minimum of 8 cycles, alone and
    in mid-traffic. A core reset in the middle of a record, with engine 1
    retired, cuts the experiment and the record, keeps every
    register and clears the retirement, and the engines scrub again. An APB
    reset during the next experiment returns the configuration registers
    to their reset values while that experiment keeps its own, and a read
    that waits through it returns a reset value. An APB read and a round 0
    are offered in the first cycle after the core pulse, and a round 0 in
    the first cycle after a second APB pulse, which latches the reset
    values."""
    bench = await new_bench(dut, "test_reset_minimum_pulse", 8, watch=True,
                            holds=True)
    d = 3
    xcfg = scaled_cfg(d, w_space=3, w_time=1)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    await bench.write("ENG_RETIRE", 0b10)
    await bench.run_cycles(16)
    if await bench.read("ENG_RETIRED") != 0b10:
        bench.fail("stimulus: engine 1 not retired")

    # core reset during a record
    exp = generate(d, 4 * xcfg.period, 0.02, seed=bench.seed)
    packets = packets_of(exp, period, closing=False, label="cut")
    bench.send(packets)
    while not bench.sb.queue:
        await bench.run_cycles(16)
    release = bench.sb.queue[0].release
    bench.sink.stalls.append((release + 2, release + 40))
    fall = release + 5
    rise = fall + RESET_PULSE_MIN
    bench.pulse_reset("core", fall, RESET_PULSE_MIN)
    await bench.wait_cycle(fall - 1)
    if bench.sink.record is None:
        bench.fail("stimulus: no record in progress at the core reset")

    # the source stops the cut experiment after the packet it is sending
    bench.syn.queue.clear()
    bench.log.info("core reset pin low from %d to %d, packet in progress: "
                   "%s", fall, rise, bench.syn.packet and
                   bench.syn.packet.label)
    read = bench.apb_submit(REG["WEIGHT"], at=rise)
    fresh = generate(d, 3 * xcfg.period + 1, 0.02, seed=bench.seed + 1)
    first = bench.send_experiment(fresh, xcfg, start=rise)
    await read.event.wait()
    if read.done_cycle != rise + 1 or read.rdata != 0x0103:
        bench.fail(f"WEIGHT read set up in {read.setup_cycle}, done in "
                   f"{read.done_cycle}, 0x{read.rdata:x}, the core reset pin "
                   f"rose in {rise}")
    busy = await bench.scrub_watch()
    if busy is None:
        bench.fail("ENG_READY never showed a scrubbing engine after an "
                   f"{RESET_PULSE_MIN}-cycle core reset")
    retired = await bench.read("ENG_RETIRED")
    if retired:
        bench.fail(f"ENG_RETIRED 0x{retired:x} after an "
                   f"{RESET_PULSE_MIN}-cycle core reset")
    while len(first[0].accepted) < len(first[0].beats):
        await bench.run_cycles(4)
    if first[0].accepted[0] <= busy:
        bench.fail(f"round 0 accepted in cycle {first[0].accepted[0]} while "
                   f"an engine scrubbed in cycle {busy}")

    # APB reset during the next experiment
    await bench.write("LATENCY", 3000)
    await bench.write("BUDGET", 700)
    close = first[xcfg.period - 1]
    while len(close.accepted) < len(close.beats):
        await bench.run_cycles(4)
    fall = close.accepted[-1] + 20
    rise = fall + RESET_PULSE_MIN
    bench.pulse_reset("apb", fall, RESET_PULSE_MIN)
    ops, caught = await caught_transfers(
        bench, lambda n: bench.apb_submit(REG["LATENCY"]), fall,
        RESET_PULSE_MIN)
    bench.apb.max_gap = 2
    if caught.rdata != 10_560 or \
            any(op.rdata not in (3000, 10_560) for op in ops):
        bench.fail(f"LATENCY reads {[op.rdata for op in ops]} across an APB "
                   f"reset from {fall} to {rise}, the read that waited (set "
                   f"up in {caught.setup_cycle}, done in {caught.done_cycle}) "
                   "must return 10560")
    weight = await bench.read("WEIGHT")
    if weight != 0x0202:
        bench.fail(f"WEIGHT reads 0x{weight:x} after an APB reset")
    while bench.syn.busy():
        await bench.run_cycles(16)
    default = scaled_cfg(3, latency=10_560, budget=5_000)
    last = generate(d, xcfg.period + 1, 0.02, seed=bench.seed + 2)
    await bench.drain()
    fall = bench.cycle + 8
    rise = fall + RESET_PULSE_MIN
    bench.pulse_reset("apb", fall, RESET_PULSE_MIN)
    sent = bench.send_experiment(last, default, start=rise)
    await bench.drain()
    runs = bench.stream.runs
    if [run.xcfg for run in runs[1:]] != [xcfg, default]:
        bench.fail(f"experiments latched {[run.xcfg for run in runs]}")
    if sent[0].accepted[0] < rise:
        bench.fail(f"round 0 accepted in cycle {sent[0].accepted[0]}, the "
                   f"APB reset pin rose in {rise}")
    if [run.state for run in runs] != ["cut", "closed", "closed"]:
        bench.fail(f"experiments ended {[run.state for run in runs]}")
    bench.watch.check_live()
    bench.holds.check()


# =============================================================================
# Accesses around the end of an APB reset
# =============================================================================

APB_SWEEP = range(-2, 12)


@cocotb.test()
async def test_apb_release_sweep(dut):
    """An APB reset of the minimum length with one transfer whose setup
    phase falls `offset` cycles after the pin rises, for offsets -2 to 11
    and once a read and once a write. Every transfer completes, a read
    returns the reset value and never the value written before the reset,
    and a write is kept."""
    bench = await new_bench(dut, "test_apb_release_sweep", 9, watch=True)
    bench.apb.max_gap = 0
    problems = []
    for offset in APB_SWEEP:
        for write in (False, True):
            await bench.write("LATENCY", 4000 + offset)
            await bench.write("WEIGHT", 0x0501)
            fall = bench.cycle + 6
            rise = fall + RESET_PULSE_MIN
            bench.pulse_reset("apb", fall, RESET_PULSE_MIN)
            value = 0x0300 | (offset & 0xF)
            if write:
                op = bench.apb_submit(REG["WEIGHT"], True, value,
                                      at=rise + offset)
            else:
                op = bench.apb_submit(REG["LATENCY"], at=rise + offset)
            await op.event.wait()
            await bench.wait_cycle(rise + 2 * RESET_PULSE_MIN)
            after = await bench.read("WEIGHT")
            latency = await bench.read("LATENCY")
            bench.log.info("offset %d %s: set up in %d, done in %d, read "
                           "0x%x, then WEIGHT 0x%x LATENCY %d", offset,
                           "write" if write else "read", op.setup_cycle,
                           op.done_cycle, op.rdata, after, latency)
            if op.err:
                problems.append(f"offset {offset}: pslverr")
            if op.setup_cycle != rise + offset:
                problems.append(f"offset {offset}: set up in "
                                f"{op.setup_cycle}")
            if latency != 10_560:
                problems.append(f"offset {offset}: LATENCY {latency} after "
                                "the reset")
            if write and after != value:
                problems.append(f"offset {offset}: WEIGHT 0x{after:x} after "
                                f"a write of 0x{value:x} completed in "
                                f"{op.done_cycle}")
            if not write and op.rdata != 10_560:
                problems.append(f"offset {offset}: LATENCY read completed in "
                                f"{op.done_cycle} returned {op.rdata}")
            if not write and after != 0x0202:
                problems.append(f"offset {offset}: WEIGHT 0x{after:x} after "
                                "the reset")
    if problems:
        bench.fail("; ".join(problems))


# =============================================================================
# Extremes of L and BUDGET
# =============================================================================

LATENCY_MAX = (1 << 20) - 1
BUDGET_MAX = (1 << 16) - 1

# L - 2 * BUDGET of the scaled rates, which leaves an A window dispatched
# within 320 cycles of its close its full BUDGET
BUDGET_GAP = 560


async def latency_shapes(bench, shapes):
    """d = 3 experiments back to back at the scaled round period, one per
    (L, BUDGET, rounds) shape. The records of every later experiment leave
    long before those of the first. Every record leaves exactly L after its
    close and agrees with the model, and the windows of every experiment
    but the second run with their full BUDGET."""
    d = 3
    items = []
    for n, (latency, budget, rounds) in enumerate(shapes):
        xcfg = scaled_cfg(d, latency=latency, budget=budget)
        if not xcfg.valid(D_MAX):
            bench.fail(f"stimulus: configuration {xcfg} not valid")
        items.append((xcfg, generate(d, rounds, 0.02, seed=bench.seed + n)))
    await run_experiments(bench, items, drain=False)
    await bench.drain(limit=max(s[0] for s in shapes) + 20_000)
    runs = bench.stream.runs
    if [run.xcfg for run in runs] != [xcfg for xcfg, _ in items]:
        bench.fail(f"experiments latched {[run.xcfg for run in runs]}")
    order = [ec.run.number for ec, _, _ in bench.sb.checked]
    bench.log.info("records in release order by experiment: %s", order)
    if order[-1] != 0 or order[0] == 0:
        bench.fail(f"stimulus: records of the first experiment are not "
                   f"the last to leave ({order})")
    for ec, rec, _ in bench.sb.checked:
        budget = ec.run.xcfg.budget
        for sec in rec.sections:
            if ec.run.number != 1 and sec.limit != budget:
                bench.fail(f"{ec.name}: section limit {sec.limit}, "
                           f"expected BUDGET {budget}")
    await bench.check_counters()


@cocotb.test()
async def test_latency_extremes(dut):
    """The largest L of the LATENCY field, then the smallest L that BUDGET
    200 allows, then the largest BUDGET with L as far above twice it as at
    the scaled rates."""
    bench = await new_bench(dut, "test_latency_extremes", 10)
    await latency_shapes(bench, [
        (LATENCY_MAX, scaled_rates(3)[2], 7),
        (2 * 200 + TAIL, 200, 13),
        (2 * BUDGET_MAX + BUDGET_GAP, BUDGET_MAX, 7)])


@cocotb.test()
async def test_budget_extremes(dut):
    """The largest BUDGET with L as far above twice it as at the scaled
    rates, then the smallest L that BUDGET 200 allows. The first
    experiment's L is an eighth of the largest, so that the test fits CI."""
    bench = await new_bench(dut, "test_budget_extremes", 11)
    await latency_shapes(bench, [
        (2 * BUDGET_MAX + BUDGET_GAP, BUDGET_MAX, 7),
        (2 * 200 + TAIL, 200, 13)])


# =============================================================================
# Rounds back to back at the shortest window period
# =============================================================================

FAST_ROUNDS = 300
FAST_BUDGET = 160
FAST_LATENCY = 560


@cocotb.test()
async def test_rounds_back_to_back(dut):
    """Rounds 1 to 300 at d = D_MAX, C = U = 1, BUDGET 160 and L 560, each
    packet offered in the cycle after the one before, with 3 % data and
    measurement faults. Epochs close as fast as admission allows and most
    windows are released not decoded a few cycles after their close, so the
    frame receives final results faster than it packs them. Every record is
    complete, leaves exactly L after its close and agrees with the model."""
    bench = await new_bench(dut, "test_rounds_back_to_back", 12)
    bench.sb.allow_not_decoded = True
    d = D_MAX
    xcfg = scaled_cfg(d, c=1, u=1, budget=FAST_BUDGET, latency=FAST_LATENCY)
    if not xcfg.valid(D_MAX):
        bench.fail(f"stimulus: configuration {xcfg} not valid")
    exp = generate(d, FAST_ROUNDS + 1, 0.03, seed=bench.seed)
    await bench.configure(xcfg)
    packets = bench.send_experiment(exp, xcfg, period=1)
    await bench.drain()
    idle = sum(b.accepted[0] - a.accepted[-1] - 1
               for a, b in zip(packets, packets[1:]))
    bench.log.info("%d records, %d cycles between packets in all",
                   bench.sb.tally["records"], idle)
    if bench.sb.tally["records"] != FAST_ROUNDS // 2 + 1:
        bench.fail(f"{bench.sb.tally['records']} records, expected "
                   f"{FAST_ROUNDS // 2 + 1}")
    await bench.check_counters()


# =============================================================================
# Builds
# =============================================================================

# Tests that fail on the current RTL, with their known issues
KNOWN_ISSUES = {}

# The largest L drains for over a million cycles, so it runs in make
# top-long. In CI test_budget_extremes releases a second experiment's records
# ahead of a first one with the largest BUDGET.
LONG_TESTS = {"test_latency_extremes"}

BUILDS = TopBuilds("test_top_release", {
    "dmax3_e2": (3, 2, ["test_chain_across_ba", "test_empty_beside_busy",
                        "test_overflow_then_light_pair",
                        "test_core_reset_table_full", "test_holds_explained",
                        "test_reset_minimum_pulse", "test_apb_release_sweep",
                        "test_latency_extremes", "test_budget_extremes",
                        "test_rounds_back_to_back"]),
    "dmax5": (5, 4, ["test_chain_across_ba", "test_empty_beside_busy",
                     "test_back_to_back_tight", "test_holds_explained",
                     "test_restart_other_distance"]),
    "default": (11, 4, ["test_rounds_back_to_back"]),
}, known=KNOWN_ISSUES, long=LONG_TESTS)

globals().update(BUILDS.pytest_functions())
