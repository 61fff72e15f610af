# =============================================================================
# test_top_spec.py : top-level cases taken from the interface specification
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_env  # noqa: E402
from sbq_env import (  # noqa: E402
    CLOCK_PS, COUNTERS, REG, STATUS_BIT, Packet, clear_sticky, generate,
    packets_of, run_experiments, scaled_cfg)
from sbq_top_build import TopBuilds  # noqa: E402
from model.constants import (  # noqa: E402
    BASIS_X, BASIS_Z, KIND_A, RESET_FENCE, TAIL)
from model.experiment import scaled_rates  # noqa: E402
from model.record import (  # noqa: E402
    FLAG_DUPLICATED, FLAG_MISMATCH, FLAG_NOT_DECODED, FLAG_VOTED, Record,
    Section, record_beats)
from model.structs import Types  # noqa: E402
from test_top import EngineFaults, time_chain  # noqa: E402
from test_top_release import HoldWatch  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "3"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "2"))

LATENCY_MAX = (1 << 20) - 1
BUDGET_MAX = (1 << 16) - 1
BUDGET_MIN = 128
WEIGHT_MAX = 15

# Reset controller timing: with the core pin first low in cycle f and first
# high again in cycle r, the fence drops in r + FENCE_RISE + RESET_FENCE
FENCE_RISE = 3

# LAST_ERR fields
LAST_ERR_VALID = 1 << 3
LAST_ERR_THREE = 1 << 16


# =============================================================================
# Monitors
# =============================================================================

class ClosedWatch:
    """s_axis_syn_tready, m_axis_cmt_tvalid and flip_strobe_o in every
    cycle in which the core is closed, from the cycle its fence rises,
    FENCE_RISE cycles after its pin falls, to the cycle before the fence
    drops. The specification states no tolerance."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.fall = bench.last_fall["core"]
        self.rise = bench.last_rise["core"]
        self.level = 1
        self.closed_cycles = 0
        self.strobes = []
        self.problems = []
        self.task = cocotb.start_soon(self._run())

    def _cycle(self):
        now = int(get_sim_time(unit="ps"))
        return (now - self.bench.t_start) // CLOCK_PS

    def closed(self, k):
        if self.fall is None:
            return False
        if self.level == 0:
            return k >= self.fall + FENCE_RISE
        return self.fall + FENCE_RISE <= k < \
            self.rise + FENCE_RISE + RESET_FENCE

    async def _run(self):
        dut = self.dut
        falling = FallingEdge(dut.clk_i)
        read_only = ReadOnly()
        while True:
            await falling
            k = self._cycle()
            await read_only
            level = int(dut.rst_ni.value)
            if level != self.level:
                self.level = level
                if level:
                    self.rise = k
                else:
                    self.fall = k
            if int(dut.flip_strobe_o.value):
                self.strobes.append(k)
            if not self.closed(k):
                continue
            self.closed_cycles += 1
            outputs = (int(dut.s_axis_syn_tready.value),
                       int(dut.m_axis_cmt_tvalid.value),
                       int(dut.flip_strobe_o.value))
            if any(outputs):
                self.problems.append((k, k - self.fall, outputs))

    def check(self):
        if self.problems:
            self.bench.fail(
                f"{len(self.problems)} closed core cycles with (tready, "
                f"tvalid, strobe) not all low, as (cycle, cycles after the "
                f"pin fell, outputs): {self.problems[:6]}")


class CounterReader:
    """Reads counters back to back while traffic runs and keeps every
    value with the cycle in which its word was taken."""

    def __init__(self, bench, names):
        self.bench = bench
        self.names = names
        self.log = []
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        bench = self.bench
        while self.running:
            for name in self.names:
                op = await bench.access(REG[name])
                if op.err:
                    bench.fail(f"read of {name} answered pslverr")
                self.log.append((op.done_cycle - 1, name, op.rdata))
            await bench.run_cycles(bench.rng.randrange(0, 24))

    async def stop(self):
        self.running = False
        await self.task


async def new_bench(dut, name, salt, holds=True):
    bench = await sbq_env.new_bench(dut, name, salt)
    bench.closed = ClosedWatch(bench)
    bench.holds = HoldWatch(bench) if holds else None
    return bench


async def exact_counters(bench, exact_drop=None):
    """The counters against the records since the last clear, with the
    window and copy counters exact: a not-decoded window has a final
    result, and the duplicated and voted flags are never carried from a
    neighbour, so each counts exactly the sections that show it."""
    got = await bench.check_counters(exact_drop=exact_drop, windows=False)
    tally = bench.sb.tally
    expect = {"CNT_WINDOWS": tally["sections"],
              "CNT_DUPLICATED": tally["duplicated"],
              "CNT_VOTED": tally["voted"]}
    wrong = {n: (got[n], v) for n, v in expect.items() if got[n] != v}
    if wrong:
        bench.fail("counters (read, counted from the records): " + ", ".join(
            f"{n} {g} {v}" for n, (g, v) in wrong.items())
            + f"; tallies {tally}")
    return got


def finish(bench):
    bench.closed.check()
    if bench.holds is not None:
        bench.holds.check()


def sections_of_checked(bench):
    return [(ec, sec) for ec, rec, _ in bench.sb.checked
            for sec in rec.sections]


# =============================================================================
# Core closed around a release
# =============================================================================

# Core pin fall relative to the release cycle of the first record, and the
# pin length
CLOSE_OFFSETS = [(-9, 8), (-3, 8), (-2, 8), (-1, 8), (0, 8), (1, 12), (2, 8),
                 (5, 8), (9, 10), (10, 8), (13, 16)]


@cocotb.test()
async def test_reset_closed_outputs(dut):
    """A core reset pin falling at offsets from -9 to 13 cycles around the
    release cycle of the first record of a d = 3 experiment, while rounds
    are being sent and the sink stalls that record. The syndrome ready, the
    commit valid and the strobe must be low in every cycle from the fence
    rising, FENCE_RISE cycles after the pin falls, until the fence drops, a
    strobe due before the fence rises must come, and a record released
    before it may only be cut. After each reset a new experiment runs
    exactly."""
    bench = await new_bench(dut, "test_reset_closed_outputs", 1)
    bench.sb.full_limit = True
    d = 3
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)
    for n, (offset, length) in enumerate(CLOSE_OFFSETS):
        exp = generate(d, 3 * xcfg.period, 0.02, seed=bench.seed + n)
        packets = packets_of(exp, scaled_rates(d)[0], closing=False,
                             label=f"cut{n}")
        for packet in packets:
            packet.tag.clean = False
        bench.send(packets)
        while not bench.sb.queue:
            await bench.run_cycles(8)
        release = bench.sb.queue[0].release
        fall = release + offset
        bench.sink.stalls.append((release + 2, release + 6))
        bench.pulse_reset("core", fall, length)
        await bench.wait_cycle(fall)
        bench.syn.queue.clear()
        bench.log.info("offset %d: release %d, pin low %d to %d", offset,
                       release, fall, fall + length - 1)
        await bench.wait_cycle(fall + length + FENCE_RISE + RESET_FENCE + 4)
        while bench.syn.busy():
            await bench.run_cycles(8)
        await bench.wait_core_ready()
        if (release in bench.closed.strobes) != (offset > -FENCE_RISE):
            bench.fail(f"offset {offset}: strobe cycles "
                       f"{bench.closed.strobes[-3:]}, release {release}, "
                       f"pin low from {fall}")
    await clear_sticky(bench)
    exp = generate(d, 2 * xcfg.period + 1, 0.02, seed=bench.seed + 99)
    bench.send_experiment(exp, xcfg)
    await bench.drain()
    if bench.closed.closed_cycles < sum(length for _, length in
                                        CLOSE_OFFSETS):
        bench.fail(f"stimulus: only {bench.closed.closed_cycles} closed "
                   "cycles watched")
    await exact_counters(bench)
    finish(bench)


# =============================================================================
# Sink stalls at the release cycle
# =============================================================================

# Stalls of m_axis_cmt_tready relative to the release cycle R of one record
# each: (first, last, late). A record is late when its first beat does not
# transfer in R. The last pattern holds the record past the next release.
STALL_PATTERNS = [
    (0, 0, True),          # the release cycle alone
    (-3, -1, False),       # ends just before the release
    (1, 1, False),         # the second beat
    (-1, 0, True),         # across the release
    ("last", "last", False),   # the last beat
    (0, "next", True),     # past the next release
    (None, None, True),    # the record queued behind
    (None, None, False),
]


@cocotb.test()
async def test_sink_stall_release(dut):
    """One record per epoch of a d = 3 experiment, each with the sink's
    tready low for a pattern of cycles at its release cycle: that cycle
    alone, the cycles before it, the second beat, the last beat, across it,
    and once long enough to hold the record past the next release, so the
    next record queues behind it. The strobe stays on its cycle, each
    record is presented exactly when the stalls allow, and CNT_LATE and
    STATUS.late count exactly the records whose first beat did not
    transfer in the release cycle."""
    bench = await new_bench(dut, "test_sink_stall_release", 2)
    bench.sb.full_limit = True
    d = 3
    xcfg = scaled_cfg(d)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    await clear_sticky(bench)
    epochs = len(STALL_PATTERNS)
    exp = generate(d, epochs * xcfg.period + 1, 0.01, seed=bench.seed)
    bench.send_experiment(exp, xcfg)
    expected_late = 0
    for k, (first, last, late) in enumerate(STALL_PATTERNS):
        expected_late += int(late)
        while sum(e.kind == "epoch" for e in bench.events) <= k:
            await bench.run_cycles(16)
        close = [e.close for e in bench.events if e.kind == "epoch"][k]
        if first is None:
            continue
        release = close.release
        length = 2 + 2 * (1 + 1 + 2) + (2 * (1 + 1) if k else 0)
        if first == "last":
            first = last = length - 1
        if last == "next":
            last = xcfg.period * period + 3
        bench.log.info("epoch %d: release %d, tready low from %d to %d",
                       k, release, release + first, release + last)
        bench.sink.stalls.append((release + first, release + last))
        bench.kick.set()
    await bench.drain()
    tally = bench.sb.tally
    bench.log.info("late records %d, expected %d", tally["late"],
                   expected_late)
    got = await exact_counters(bench, exact_drop=0)
    if got["CNT_LATE"] != expected_late:
        bench.fail(f"CNT_LATE {got['CNT_LATE']}, expected {expected_late} "
                   "from the stall patterns")
    finish(bench)


# =============================================================================
# Stall across releases of two experiments out of close order
# =============================================================================

@cocotb.test()
async def test_stall_two_experiments(dut):
    """Two d = 3 experiments back to back, the first with three times the
    scaled L, so that the records of the second fall due between those of
    the first. The sink is stalled from just before the first release
    until every record of both is due, so they queue and must leave in
    release order, not in close order, each beat in the cycle after the
    one before, with every strobe on its cycle and every record counted
    late."""
    bench = await new_bench(dut, "test_stall_two_experiments", 13)
    bench.sb.full_limit = True
    await clear_sticky(bench)
    d = 3
    first = scaled_cfg(d, latency=3 * scaled_rates(d)[1] + 1)
    second = scaled_cfg(d)
    items = [(first, generate(d, 2 * first.period + 1, 0.01,
                              seed=bench.seed)),
             (second, generate(d, 2 * second.period + 1, 0.01,
                               seed=bench.seed + 1))]
    sent = await run_experiments(bench, items, drain=False)
    closer = sent[0][first.period - 1]
    while len(closer.accepted) < len(closer.beats):
        await bench.run_cycles(8)
    release = closer.accepted[-1] + first.latency
    stall = (release - 3, release + first.latency)
    bench.sink.stalls.append(stall)
    bench.kick.set()
    await bench.drain()
    order = [(ec.run.number, ec.epoch, ec.release)
             for ec, _, _ in bench.sb.checked]
    bench.log.info("sink stalled from %d to %d, records (experiment, "
                   "epoch, release) in sent order: %s", *stall, order)
    inside = [o for o in order if stall[0] <= o[2] <= stall[1]]
    if len({o[0] for o in inside}) < 2 or \
            [o[0] for o in inside] == sorted(o[0] for o in inside):
        bench.fail(f"stimulus: the stalled records {inside} do not "
                   "interleave two experiments")
    got = await exact_counters(bench, exact_drop=0)
    if got["CNT_LATE"] < len(inside):
        bench.fail(f"CNT_LATE {got['CNT_LATE']} for {len(inside)} records "
                   "held by the stall")
    finish(bench)


# =============================================================================
# Release entry count returned by the sink
# =============================================================================

@cocotb.test()
async def test_entry_return_cycle(dut):
    """d = 3 with the sink stalled until every release entry holds a
    waiting record, and the closing packet offered after that, so its
    tlast beat, which fixes a T_close, waits for a release entry. When the
    sink resumes, the count rises from the second cycle after the last
    beat of the first record leaves, so the held beat must be accepted in
    exactly that cycle, and the record it fixes leaves L later."""
    from test_top_release import fill_table
    bench = await new_bench(dut, "test_entry_return_cycle", 14)
    bench.sb.full_limit = True
    d = 3
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)
    await clear_sticky(bench)
    entries = bench.cfg.REL_ENTRIES
    exp = generate(d, entries * xcfg.period, 0.01, seed=bench.seed)
    closing, filled, stall_from = await fill_table(bench, xcfg, exp)
    closing.at = filled + 6
    bench.send([closing], start=0)
    resume = closing.at + 80
    bench.sink.stalls[-1] = (stall_from, resume - 1)
    bench.kick.set()
    ends = []
    complete = bench.sb.complete

    def keep(item, obs):
        ends.append(obs.end)
        complete(item, obs)

    bench.sb.complete = keep
    await bench.drain()
    tlast = closing.accepted[-1]
    bench.log.info("table filled in %d, closing offered in %d, sink resumed "
                   "in %d, first record ended in %d, closing tlast accepted "
                   "in %d", filled, closing.at, resume, ends[0], tlast)
    if tlast != ends[0] + 2:
        bench.fail(f"closing tlast accepted in cycle {tlast}, the first "
                   f"waiting record sent its last beat in cycle {ends[0]}, "
                   f"so a release entry is free from cycle {ends[0] + 2}")
    await exact_counters(bench, exact_drop=0)
    finish(bench)


# =============================================================================
# Restart on the cycle an epoch closes
# =============================================================================

# (d of the running experiment, d, L and BUDGET of the new one, cycle
# after the closing tlast in which the header is first offered). Each new
# L leaves 560 cycles above twice its BUDGET, as the scaled rates do, so
# that its A windows get their full BUDGET.
RESTART_PLAN = [(3, 3, 1440, 440, 1), (3, 3, 1100, 270, 2),
                (5, 3, 1440, 440, 1), (3, 5, 3601, 920, 1),
                (5, 5, 2400, 920, 4)]


@cocotb.test()
async def test_restart_at_epoch_close(dut):
    """The round-0 header of a new experiment offered 1 to 4 cycles after
    the tlast beat that closes epoch 1 of the running one, at the distance
    and L of the plan. The header reveals an abort, so it fixes a T_close and
    is held until its release interval clears that of the epoch. The epoch
    record leaves at its close plus the old L, the abort record at the
    header's acceptance plus the old L, and the new experiment runs at its
    own distance and L."""
    bench = await new_bench(dut, "test_restart_at_epoch_close", 3)
    bench.sb.full_limit = True
    gap = bench.cfg.REL_GAP
    plan = [p for p in RESTART_PLAN if max(p[0], p[1]) <= D_MAX]
    results = []
    for n, (d_old, d_new, latency, budget, offset) in enumerate(plan):
        old = scaled_cfg(d_old)
        new = scaled_cfg(d_new, latency=latency, budget=budget)
        await bench.configure(old)
        running = generate(d_old, 2 * old.period + 3, 0.01,
                           seed=bench.seed + 2 * n)
        first = packets_of(running, scaled_rates(d_old)[0], closing=False,
                           label=f"old{n}")
        for packet in first:
            packet.tag.clean = False
        close = 2 * old.period - 1
        first = first[:close + 1]
        bench.send(first)
        while len(first[0].accepted) < len(first[0].beats):
            await bench.run_cycles(8)
        await bench.configure(new)
        fresh = generate(d_new, 2 * new.period + 1, 0.01,
                         seed=bench.seed + 2 * n + 1)
        second = packets_of(fresh, scaled_rates(d_new)[0], label=f"new{n}")
        closer = first[close]
        base = closer.at + len(closer.beats) - 1 + offset
        bench.send(second, start=base)
        await bench.drain()
        t_close = closer.accepted[-1]
        header = second[0].accepted[0]
        offered = max(second[0].at, t_close + 1)
        results.append((n, t_close, offered, header))
        bench.log.info("plan %d: epoch closed in %d, round 0 offered in %d, "
                       "accepted in %d (REL_GAP %d)", n, t_close, offered,
                       header, gap)
        runs = bench.stream.runs[-2:]
        shape = [(r.xcfg.d, r.state, r.abort_reason) for r in runs]
        if shape != [(d_old, "aborted", "restart"), (d_new, "closed", "")]:
            bench.fail(f"plan {n}: experiments {shape}")
        if header - t_close < gap:
            bench.fail(f"plan {n}: restart header accepted {header - t_close} "
                       f"cycles after the epoch close, within REL_GAP {gap}")
        if header > t_close + gap + 1 and header > offered:
            bench.fail(f"plan {n}: restart header offered in {offered} held "
                       f"until {header}, {header - t_close} cycles after the "
                       f"epoch close, where spacing holds it to "
                       f"{t_close + gap} and the registered header adds "
                       "one cycle")
    await exact_counters(bench, exact_drop=0)
    finish(bench)


# =============================================================================
# Extremes of the configuration, back to back
# =============================================================================

def extreme_plan():
    """Back-to-back experiments that pair the smallest and largest legal
    value of each configuration field."""
    top = D_MAX
    big = top if top <= 7 else 7
    shapes = [
        # d, c, u, w_space, w_time, budget, latency, init, readout, rounds
        (3, 1, top, WEIGHT_MAX, 1, BUDGET_MIN, 2 * BUDGET_MIN + TAIL,
         BASIS_X, BASIS_Z, 2 * (1 + top) + 1),
        (big, top, 1, 1, WEIGHT_MAX, BUDGET_MAX, LATENCY_MAX, BASIS_Z,
         BASIS_Z, 2 * (top + 1) + 2),
        (3, top, top, WEIGHT_MAX, WEIGHT_MAX, None, None, BASIS_Z,
         BASIS_X, 2 * (2 * top) + 1),
        (big, 1, 1, 1, 1, None, None, BASIS_X, BASIS_X, 7),
    ]
    out = []
    for d, c, u, ws, wt, budget, latency, init, readout, rounds in shapes:
        _, scaled_latency, scaled_budget = scaled_rates(d)
        if budget is None:
            budget = scaled_budget
            latency = scaled_latency
        out.append((scaled_cfg(d, c=c, u=u, w_space=ws, w_time=wt,
                               budget=budget, latency=latency,
                               init_basis=init, readout_basis=readout),
                    rounds))
    return out


@cocotb.test()
async def test_config_extremes(dut):
    """Four experiments back to back, each round 0 offered one round period
    after the closing packet before it: d = 3 with C = 1, U = D_MAX, the
    largest space weight, the smallest time weight, the smallest BUDGET
    and the smallest L it allows, where every window is below its dispatch
    need and is released not decoded with a limit of 0; the largest d of
    the build with C = D_MAX, U = 1, the weights swapped and the largest
    BUDGET and L together; d = 3 with C = U = D_MAX and both weights at
    15; and the largest d with C = U = 1 and both weights at 1. Every
    record agrees with the model and leaves exactly L after its close, and
    every decoded window runs with its full BUDGET."""
    bench = await new_bench(dut, "test_config_extremes", 4)
    bench.sb.allow_not_decoded = True
    await clear_sticky(bench)
    items = []
    for n, (xcfg, rounds) in enumerate(extreme_plan()):
        if not xcfg.valid(D_MAX):
            bench.fail(f"stimulus: configuration {xcfg} not valid")
        exp = generate(xcfg.d, rounds, 0.01, seed=bench.seed + n,
                       init_basis=xcfg.init_basis,
                       readout_basis=xcfg.readout_basis)
        items.append((xcfg, exp))
    await run_experiments(bench, items, drain=False)
    await bench.drain(limit=LATENCY_MAX + 40_000)
    runs = bench.stream.runs
    if [run.xcfg for run in runs] != [xcfg for xcfg, _ in items]:
        bench.fail(f"experiments latched {[run.xcfg for run in runs]}")
    problems = []
    for ec, rec, _ in bench.sb.checked:
        budget = ec.run.xcfg.budget
        for sec in rec.sections:
            below = ec.run.number == 0
            if below and (sec.limit != 0 or
                          not sec.flags & FLAG_NOT_DECODED):
                problems.append(f"{ec.name}: limit {sec.limit}, flags "
                                f"{sec.flags:06b}, expected not decoded "
                                "with limit 0 at BUDGET 128")
            if not below and sec.limit != budget:
                problems.append(f"{ec.name}: limit {sec.limit}, expected "
                                f"BUDGET {budget}")
    if problems:
        bench.fail("; ".join(problems[:6]))
    await exact_counters(bench, exact_drop=0)
    finish(bench)


# =============================================================================
# Largest F window
# =============================================================================

@cocotb.test()
async def test_largest_f(dut):
    """d = C = U = D_MAX with the closing packet in place of the round that
    would close A_2, so that F after A_1 spans C + 2U layers with the
    readout layer, which is LAYERS_MAX, in each pairing of initialized and
    readout basis, at 3 % noise with a measurement error in the last round
    of each basis. Every record agrees with the model and leaves exactly L
    after its close."""
    bench = await new_bench(dut, "test_largest_f", 15)
    bench.sb.allow_not_decoded = True
    d = D_MAX
    items = []
    for n, (init, readout) in enumerate(((BASIS_X, BASIS_X),
                                         (BASIS_X, BASIS_Z),
                                         (BASIS_Z, BASIS_Z))):
        xcfg = scaled_cfg(d, init_basis=init, readout_basis=readout)
        rounds = 2 * xcfg.period + xcfg.c + xcfg.u - 1
        exp = generate(d, rounds, 0.03, seed=bench.seed + n,
                       init_basis=init, readout_basis=readout)
        for basis in (BASIS_X, BASIS_Z):
            time_chain(exp, basis, rounds - 1, rounds - 1)
        items.append((xcfg, exp))
    await run_experiments(bench, items)
    spans = [(ec.name, sec.last - sec.first + 1) for ec, sec in
             sections_of_checked(bench) if sec.kind == 2]
    bench.log.info("F sections (record, committed rounds): %s", spans)
    longest = 3 * D_MAX
    if max(span for _, span in spans) != longest:
        bench.fail(f"stimulus: no F section commits {longest} rounds")
    await exact_counters(bench, exact_drop=0)
    finish(bench)


# =============================================================================
# Abort in every window state
# =============================================================================

# Abort kinds, each revealed by a beat offered a number of cycles after the
# tlast that closes epoch 1
ABORT_KINDS = ["gap", "duplicate", "restart", "early", "missing",
               "restart_end", "restart_short"]
ABORT_OFFSETS = [1, 12, 30, 60, 100, 150, 200, 260, 330, 420]

# CI leaves out offsets 12, 100 and 330, and make top-long runs them. Every
# kind still meets A_1 waiting, A_1 running, B_0 running and both finished
# (offset 12 is revealed in the same cycle as offset 1). Each offset keeps
# its experiments of the whole sweep.
ABORT_OFFSETS_CI = [1, 30, 60, 150, 200, 260, 420]


def abort_packets(exp, xcfg, kind, offset, period):
    """Packets up to the close of epoch 1, then the packet that aborts."""
    packets = packets_of(exp, period, closing=False)
    for packet in packets:
        packet.tag.clean = False
    close = 2 * xcfg.period - 1
    keep = packets[:close + 1]
    victim = packets[close + 1]
    base = keep[-1].at + len(keep[-1].beats) - 1 + offset
    index = victim.beats[0] & 0x7FFF
    if kind == "gap":
        victim.beats[0] = (victim.beats[0] & ~0x7FFF) | (index + 1)
    elif kind == "duplicate":
        victim.beats[0] = (victim.beats[0] & ~0x7FFF) | (index - 1)
    elif kind == "restart":
        victim.beats[0] &= ~0x7FFF
    elif kind == "restart_end":
        victim.beats[0] = (victim.beats[0] & ~0x7FFF) | (1 << 15)
    elif kind == "restart_short":
        victim = Packet([victim.beats[0] & ~0x7FFF], tag=victim.tag)
    elif kind == "early":
        victim = Packet(victim.beats[:1], tag=victim.tag)
    elif kind == "missing":
        victim.beats.append(0x5555)
    victim.at = base
    victim.label = f"{kind} after {offset}"
    return keep + [victim]


@cocotb.test()
async def test_abort_every_state(dut):
    """d = 3 experiments at 3 % noise aborted by a round gap, a duplicate
    index, a round 0, an early tlast, a missing tlast, a round 0 with the
    end flag or a round 0 cut to its header, revealed by a beat offered
    from 1 to 420 cycles after the tlast that closes epoch 1 (seven of the
    ten offsets in CI), so that the abort meets A_1 waiting, loading or
    running, B_0 waiting for it or running, and both finished. The engine
    handshakes are watched to name the state met. Every epoch and F record
    agrees with the model and leaves exactly L after its beat. The two
    round-0 cases also count a dropped packet and start no experiment."""
    bench = await new_bench(dut, "test_abort_every_state", 5)
    bench.sb.allow_not_decoded = True
    d = 3
    xcfg = scaled_cfg(d)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    await clear_sticky(bench)
    faults = EngineFaults(bench, dut)
    faults.start()
    states = []
    offsets = ABORT_OFFSETS if os.environ.get("SBQ_LONG") else \
        ABORT_OFFSETS_CI
    for offset in offsets:
        n = ABORT_OFFSETS.index(offset)
        for m, kind in enumerate(ABORT_KINDS):
            exp = generate(d, 2 * xcfg.period + 2, 0.03,
                           seed=bench.seed + 10 * n + m)
            packets = abort_packets(exp, xcfg, kind, offset, period)
            bench.send(packets)
            victim = packets[-1]
            while not victim.accepted:
                await bench.run_cycles(4)
            revealed = None if kind == "missing" else victim.accepted[0]
            await bench.drain()
            if revealed is None:
                revealed = victim.accepted[len(victim.beats) - 2]
            t_close = packets[-2].accepted[-1]
            busy = []
            for e in range(ENGINES):
                starts = [c for c in faults.launches[e] if c > t_close]
                ends = [c for c in faults.results[e] if c > t_close]
                for start in starts:
                    end = min([c for c in ends if c >= start],
                              default=None)
                    if start <= revealed and (end is None or
                                              end >= revealed):
                        key = faults.fields.get(start)
                        busy.append("ABF"[key["kind"]] + "XZ"[key["basis"]]
                                    if key else "?")
            states.append((kind, offset, revealed - t_close,
                           sorted(busy)))
            if kind == "restart":
                # the round 0 started an experiment of its own, closed here
                end = Packet([1 | (1 << 15) | (0x1234 << 16), 0],
                             tag=victim.tag, label="closing after restart")
                bench.send([end])
                await bench.drain()
    bench.log.info("abort states (kind, offset, cycles after the close, "
                   "windows running): %s", states)
    faults.stop()
    aborts = [ec for ec, _, _ in bench.sb.checked if ec.abort]
    if len(aborts) != len(offsets) * len(ABORT_KINDS):
        bench.fail(f"{len(aborts)} abort records for "
                   f"{len(offsets) * len(ABORT_KINDS)} aborts")
    if not any(state[3] for state in states):
        bench.fail("stimulus: no abort met a running window")
    drops = sum(1 for e in bench.events if e.kind in ("drop", "length"))
    if drops != 2 * len(offsets):
        bench.fail(f"{drops} dropped packets seen by the stream model, "
                   f"expected {2 * len(offsets)}")
    await exact_counters(bench, exact_drop=drops)
    finish(bench)


# =============================================================================
# Duplicated share from the spec and the counters read in traffic
# =============================================================================

@cocotb.test()
async def test_duplicated_share(dut):
    """d = 3 and 5 at 0.5 % noise, with the counters read back to back
    while the records leave. With four engines no more than two windows
    are ready at once, so every window must run on two or more copies,
    and with any number of engines each copy counter equals the sections
    that show its flag. A counter read never falls, counts at least the
    windows of the records released before its word was taken and at most
    those of the epochs closed before it."""
    bench = await new_bench(dut, "test_duplicated_share", 6)
    bench.sb.full_limit = True
    await clear_sticky(bench)
    reader = CounterReader(bench, ["CNT_WINDOWS", "CNT_DUPLICATED",
                                   "CNT_VOTED"])
    items = []
    for n, d in enumerate(d for d in (3, 5) if d <= D_MAX):
        xcfg = scaled_cfg(d)
        items.append((xcfg, generate(d, 4 * xcfg.period + 1, 0.005,
                                     seed=bench.seed + n)))
    await run_experiments(bench, items)
    await reader.stop()
    got = await exact_counters(bench, exact_drop=0)
    sections = sections_of_checked(bench)
    single = [f"{ec.name} {'ABF'[sec.kind]}{'XZ'[sec.basis]}"
              for ec, sec in sections
              if not sec.flags & (FLAG_DUPLICATED | FLAG_VOTED)]
    bench.log.info("windows %d, duplicated %d, voted %d, single %s",
                   got["CNT_WINDOWS"], got["CNT_DUPLICATED"],
                   got["CNT_VOTED"], single)
    if ENGINES >= 4 and single:
        bench.fail(f"{len(single)} of {len(sections)} windows ran on one "
                   f"copy with {ENGINES} engines: {single[:8]}")

    # reads against the records
    closes = [(ec.t_close, ec.release, rec.sections)
              for ec, rec, _ in bench.sb.checked]
    last = {}
    wrong = []
    for taken, name, value in reader.log:
        if value < last.get(name, 0):
            wrong.append(f"{name} fell to {value} in cycle {taken}")
        last[name] = value
        released = [s for _, release, secs in closes if release < taken
                    for s in secs]
        closed = [s for t_close, _, secs in closes if t_close < taken
                  for s in secs]
        if name == "CNT_WINDOWS":
            low = len(released)
        elif name == "CNT_DUPLICATED":
            low = sum(1 for s in released if s.flags & FLAG_DUPLICATED)
        else:
            low = sum(1 for s in released if s.flags & FLAG_VOTED)
        if not low <= value <= len(closed):
            wrong.append(f"{name} {value} in cycle {taken}, expected "
                         f"{low} to {len(closed)}")
    bench.log.info("%d counter reads in traffic", len(reader.log))
    if wrong:
        bench.fail("; ".join(wrong[:6]))
    finish(bench)


# =============================================================================
# LAST_ERR contents for each stage
# =============================================================================

# Stages whose check value is changed in one copy, as error buffer bits
STAGE_ORDER = [0b001, 0b010, 0b100, 0b011, 0b110, 0b111]


@cocotb.test()
async def test_last_err_stages(dut):
    """On every window that runs on two or more copies, the growth
    signature, the fusion checksum or the peel signature of the copy of
    the highest engine is inverted in one bit, one stage set after the
    other, while LAST_ERR is read back to back. The masks stay as decoded,
    so every record still agrees with the model. Each such window loads
    LAST_ERR once, with exactly the changed stages, the valid bit, the
    engines of its copies, and copy 2 and the three flag as the number of
    copies says. CNT_MISMATCH counts exactly those windows."""
    bench = await new_bench(dut, "test_last_err_stages", 7)
    bench.sb.allow_mismatch = True
    d = 3
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)
    await clear_sticky(bench)
    types = Types(bench.cfg)
    offsets = types["result_t"].offsets()
    stage_bits = [1 << offsets[name][0]
                  for name in ("grow_sig", "fuse_check", "peel_sig")]
    faults = EngineFaults(bench, dut)
    changed = []

    def flip(engine, launch):
        members = faults.members(launch) if launch in faults.groups else []
        if len(members) < 2 or engine != max(members) or \
                len(changed) >= len(STAGE_ORDER) or ENGINES > 2 and changed:
            return 0
        stages = STAGE_ORDER[len(changed)]
        changed.append((launch, stages, members))
        return sum(bit for n, bit in enumerate(stage_bits)
                   if (stages >> n) & 1)

    faults.flip_rule = flip
    faults.start()
    reader = CounterReader(bench, ["LAST_ERR"])

    # Z chains with empty X windows, so that windows of Z run on both
    exp = generate(d, 8 * xcfg.period + 1, 0.0, seed=bench.seed)
    for epoch in range(8):
        first = epoch * xcfg.period + 1
        time_chain(exp, BASIS_Z, first, first + 1)
    bench.send_experiment(exp, xcfg)
    await bench.drain()
    await reader.stop()
    faults.stop()

    loads = []
    for _, _, value in reader.log:
        if not loads or loads[-1] != value:
            loads.append(value)
    loads = [value for value in loads if value]
    expected = []
    for _, stages, members in changed:
        copies = members + [0] * (3 - len(members))
        expected.append(stages | LAST_ERR_VALID | (copies[0] << 4)
                        | (copies[1] << 8) | (copies[2] << 12)
                        | (LAST_ERR_THREE if len(members) == 3 else 0))
    bench.log.info("changed windows %s; LAST_ERR loads %s, expected %s",
                   [(launch, f"{stages:03b}", members)
                    for launch, stages, members in changed],
                   [f"0x{v:05x}" for v in loads],
                   [f"0x{v:05x}" for v in expected])
    if not changed:
        bench.fail("stimulus: no window ran on two copies")

    def engines_of(value):
        return sorted({(value >> 4) & 0xF, (value >> 8) & 0xF} |
                      ({(value >> 12) & 0xF} if value & LAST_ERR_THREE
                       else set()))

    problems = []
    if len(loads) != len(expected):
        problems.append(f"{len(loads)} distinct LAST_ERR values read for "
                        f"{len(expected)} disagreeing windows")
    for n, (seen, want) in enumerate(zip(loads, expected)):
        if seen & 0x7 != want & 0x7 or not seen & LAST_ERR_VALID:
            problems.append(f"load {n}: LAST_ERR 0x{seen:05x}, expected "
                            f"error buffer {want & 7:03b} and valid")
        if engines_of(seen) != engines_of(want):
            problems.append(f"load {n}: engines {engines_of(seen)}, the "
                            f"copies ran on {engines_of(want)}")
        if not seen & LAST_ERR_THREE and (seen >> 12) & 0xF:
            problems.append(f"load {n}: copy 2 is {(seen >> 12) & 0xF} with "
                            "two copies compared")
        if seen >> 17:
            problems.append(f"load {n}: reserved bits set in 0x{seen:x}")
        if seen != want:
            bench.log.info("load %d: 0x%05x against 0x%05x in copy order "
                           "of the engine numbers", n, seen, want)
    count = await bench.read("CNT_MISMATCH")
    status = await bench.read("STATUS")
    if count != len(changed):
        problems.append(f"CNT_MISMATCH {count} for {len(changed)} windows "
                        "whose copies disagreed")
    if not (status >> STATUS_BIT["mismatch"]) & 1:
        problems.append("STATUS.mismatch clear")
    own = [sec for _, sec in sections_of_checked(bench)
           if sec.flags & FLAG_MISMATCH
           and sec.flags & (FLAG_DUPLICATED | FLAG_VOTED)]
    if len(own) < len(changed):
        problems.append(f"{len(own)} compared sections flagged mismatch for "
                        f"{len(changed)} disagreeing windows")
    if problems:
        bench.fail("; ".join(problems[:8]))
    finish(bench)


# =============================================================================
# Counter clear and status clear meeting an event
# =============================================================================

DROP_BIT = 1 << STATUS_BIT["drop"]
DROP_COUNTER = 1 << COUNTERS.index("CNT_DROP")


async def stray_at(bench, cycle, index=5):
    """A packet dropped at its header, offered in `cycle`. Returns the
    cycle in which its header was accepted."""
    packet = Packet([index | (0x1234 << 16), 0x0F0F_0000_0000_0005],
                    at=cycle, label="stray")
    bench.syn.queue.append(packet)
    bench.kick.set()
    while len(packet.accepted) < len(packet.beats):
        await bench.run_cycles(2)
    return packet.accepted[0]


async def drop_report_cycle(bench):
    """Cycle of the drop event relative to the header, from CNT_DROP read
    back to back in two phases, so that some read completes in every
    cycle around it. A read that completes in cycle a holds the events
    reported up to cycle a - 2."""
    seen = {}
    for phase in (0, 1):
        before = await bench.read("CNT_DROP")
        header = bench.cycle + 40
        ops = [bench.apb_submit(REG["CNT_DROP"], at=header - 8 + phase + 2 * n)
               for n in range(20)]
        accepted = await stray_at(bench, header)
        await ops[-1].event.wait()
        if accepted != header:
            bench.fail(f"stimulus: stray header offered in {header}, "
                       f"accepted in {accepted}")
        for op in ops:
            seen[op.done_cycle - header] = op.rdata - before
    counted = sorted(r for r, v in seen.items() if v)
    if not counted or any(v != 1 for v in seen.values() if v) or any(
            seen[r] == 0 for r in seen if r > counted[0]):
        bench.fail(f"CNT_DROP around one dropped header, by completion "
                   f"cycle after the header: {sorted(seen.items())}")
    return counted[0] - 2


@cocotb.test()
async def test_clear_meets_event(dut):
    """A packet dropped at its header while no experiment runs, with a
    CNT_CLEAR of CNT_DROP and, in a second sweep, a W1C of STATUS.drop
    completing one cycle before, in and one cycle after the cycle in
    which the drop is reported. That cycle is found first from CNT_DROP
    read back to back around the header. A clear and an event in one
    cycle leave the counter at 1 and the status bit set, and a read
    started in the cycle after the clear shows the events of the clear's
    access phase."""
    bench = await new_bench(dut, "test_clear_meets_event", 8)
    bench.apb.max_gap = 0
    event = await drop_report_cycle(bench)
    bench.log.info("drop reported %d cycles after its header", event)
    problems = []
    for name, data, mask in (("CNT_CLEAR", DROP_COUNTER, None),
                             ("STATUS", DROP_BIT, DROP_BIT)):
        target = "CNT_DROP" if mask is None else "STATUS"
        for delta in (-1, 0, 1):
            await bench.write("CNT_CLEAR", (1 << len(COUNTERS)) - 1)
            await bench.write("STATUS", (1 << len(STATUS_BIT)) - 1)
            header = bench.cycle + 40
            done = header + event + delta
            clear = bench.apb_submit(REG[name], True, data, at=done - 1)
            now = bench.apb_submit(REG[target], at=done + 1)
            accepted = await stray_at(bench, header)
            await now.event.wait()
            later = await bench.read(target)
            if accepted != header or clear.done_cycle != done or \
                    now.setup_cycle != done + 1:
                bench.fail(f"stimulus: header {accepted} for {header}, "
                           f"clear done {clear.done_cycle} for {done}, read "
                           f"set up {now.setup_cycle}")
            got = (now.rdata, later) if mask is None else \
                (int(bool(now.rdata & mask)), int(bool(later & mask)))
            want = {-1: (0, 1), 0: (1, 1), 1: (0, 0)}[delta]
            bench.log.info("%s completing %+d cycles from the event: read "
                           "at once %d, later %d", name, delta, *got)
            if got != want:
                problems.append(f"{name} completing {delta:+d} cycles from "
                                f"the drop event: {target} read at once "
                                f"{got[0]} and later {got[1]}, expected "
                                f"{want[0]} and {want[1]}")
    if problems:
        bench.fail("; ".join(problems))
    finish(bench)


# =============================================================================
# Software retirement swept over the window states
# =============================================================================

RETIRE_OFFSETS = [0, 8, 16, 24, 40, 60, 90, 120, 160, 200, 250, 300, 360]


@cocotb.test()
async def test_retire_sweep(dut):
    """d = 3 experiments at 2 % noise, each after a core reset that returns
    every engine, with one engine retired by ENG_RETIRE from 0 to 360
    cycles after the tlast that closes epoch 1, so that the retirement
    meets the copies of A_1 and B_0 of that engine loading, running,
    delivered and waiting for a partner, or idle. A copy aborted or left
    out by the retirement is run again where its deadline allows, or its
    window is released not decoded. Every record leaves exactly L after
    its close and agrees with the model, ENG_RETIRED shows that engine
    alone, and the window and copy counters equal the sections that show
    them."""
    bench = await new_bench(dut, "test_retire_sweep", 10)
    bench.sb.allow_not_decoded = True
    bench.sb.allow_lost = True
    d = 3
    xcfg = scaled_cfg(d)
    faults = EngineFaults(bench, dut)
    faults.start()
    states = []
    for n, offset in enumerate(RETIRE_OFFSETS):
        victim = n % ENGINES
        fall = bench.cycle + 4
        bench.pulse_reset("core", fall, 8)
        await bench.wait_cycle(fall + 8 + FENCE_RISE + RESET_FENCE + 4)
        await bench.wait_core_ready()
        await bench.configure(xcfg)
        await clear_sticky(bench)
        exp = generate(d, 3 * xcfg.period + 2, 0.02, seed=bench.seed + n)
        packets = bench.send_experiment(exp, xcfg)
        closer = packets[2 * xcfg.period - 1]
        while len(closer.accepted) < len(closer.beats):
            await bench.run_cycles(2)
        t_close = closer.accepted[-1]
        await bench.wait_cycle(t_close + offset)
        op = await bench.write("ENG_RETIRE", 1 << victim)
        written = op.done_cycle
        running = [c for c in faults.launches[victim] if c > t_close
                   and not any(c <= r < written
                               for r in faults.results[victim])]
        delivered = [c for c in faults.launches[victim] if c > t_close
                     and any(c <= r < written
                             for r in faults.results[victim])]
        states.append((offset, victim, written - t_close, len(running),
                       len(delivered)))
        await bench.drain()
        retired = await bench.read("ENG_RETIRED")
        status = await bench.read("STATUS")
        if retired != 1 << victim or \
                not (status >> STATUS_BIT["retired"]) & 1:
            bench.fail(f"offset {offset}: ENG_RETIRED 0x{retired:x}, STATUS "
                       f"0x{status:03x} after retiring engine {victim}")
        await exact_counters(bench, exact_drop=0)
    faults.stop()
    bench.log.info("retirements (offset, engine, cycles after the close, "
                   "copies running, copies delivered since the close): %s",
                   states)
    finish(bench)


# =============================================================================
# Work limit against the deadline
# =============================================================================

@cocotb.test()
async def test_limit_rule(dut):
    """d = 3 at 3 % noise with L at its smallest legal value for BUDGET
    (2 * BUDGET + Tail), so that A windows always and B and F windows
    often start with less than BUDGET before their deadline. The engine
    dispatch handshakes are watched. Every launch with a limit below BUDGET
    must leave the same number of cycles between its dispatch plus its
    limit and its window's deadline (release minus Tail, minus BUDGET for
    an A window), every launch must leave at least that many when it runs
    with BUDGET, and every section carries the limit of the last launch of
    its window, or 0 when it was released not decoded."""
    bench = await new_bench(dut, "test_limit_rule", 11)
    bench.sb.allow_not_decoded = True
    d = 3
    base = scaled_cfg(d)
    xcfg = scaled_cfg(d, latency=2 * base.budget + TAIL)
    await bench.configure(xcfg)
    await clear_sticky(bench)
    faults = EngineFaults(bench, dut)
    faults.start()
    exp = generate(d, 6 * xcfg.period + 3, 0.03, seed=bench.seed)
    bench.send_experiment(exp, xcfg)
    await bench.drain()
    faults.stop()

    budget = xcfg.budget
    launches = sorted(faults.groups)
    used = set()
    margins = []
    problems = []
    for ec, rec, _ in bench.sb.checked:
        for sec in rec.sections:
            deadline = ec.release - TAIL - (budget if sec.kind == KIND_A
                                            else 0)
            mine = [c for c in launches if c not in used
                    and ec.t_close < c <= deadline
                    and faults.fields.get(c, {}).get("kind") == sec.kind
                    and faults.fields[c]["basis"] == sec.basis]
            name = f"{ec.name} {'ABF'[sec.kind]}{'XZ'[sec.basis]}"
            if sec.flags & FLAG_NOT_DECODED and not mine:
                if sec.limit != 0:
                    problems.append(f"{name}: not decoded with limit "
                                    f"{sec.limit}")
                continue
            if not mine:
                problems.append(f"{name}: no launch seen before its "
                                f"deadline {deadline}")
                continue
            used.update(mine)
            for c in mine:
                limit = faults.fields[c]["limit"]
                margins.append((deadline - c - limit, limit, name, c))
            last = faults.fields[mine[-1]]["limit"]
            if not sec.flags & FLAG_NOT_DECODED and sec.limit != last:
                problems.append(f"{name}: section limit {sec.limit}, last "
                                f"launch in {mine[-1]} ran with {last}")
    short = sorted({m for m, limit, _, _ in margins if limit < budget})
    bench.log.info("launches %d, below BUDGET %d, margins below BUDGET %s",
                   len(margins), sum(1 for m in margins if m[1] < budget),
                   short)
    if not short:
        bench.fail("stimulus: no launch ran with less than BUDGET")
    if len(short) > 1:
        problems.append("launches below BUDGET leave different cycles from "
                        "dispatch plus limit to the deadline: " + ", ".join(
                            f"{m} ({name}, dispatch {c}, limit {limit})"
                            for m, limit, name, c in margins
                            if limit < budget)[:600])
    full = [(m, name) for m, limit, name, _ in margins
            if limit == budget and m < short[0]]
    if full:
        problems.append(f"launches with BUDGET closer to the deadline than "
                        f"the others: {full[:4]}")
    if problems:
        bench.fail("; ".join(problems[:6]))
    await exact_counters(bench, exact_drop=0)
    finish(bench)


# =============================================================================
# Round index wrap
# =============================================================================

ROUND_MASK = (1 << 15) - 1
WRAP_ROUNDS = ROUND_MASK + 1 + 20


def wrap_index(layer):
    """Round index of a layer: index 0 starts the experiment, so the index
    after 32,767 is 1."""
    return layer if layer <= ROUND_MASK else (layer - 1) % ROUND_MASK + 1


def wrap_stamp(layer):
    return (layer * 1_000_003 + 7) & ((1 << 48) - 1)


def wrap_record(ec, xcfg, layers):
    """Record of an epoch of the wrap test, where every window is released
    not decoded with a limit of 0 and no correction."""
    period = xcfg.period
    d = xcfg.d
    windows = []
    if ec.final:
        k = layers // period - 1
        first = k * period + xcfg.c if k >= 0 else 0
        kind = 2
        for basis in (BASIS_X, BASIS_Z):
            last = layers if basis == xcfg.readout_basis else layers - 1
            windows.append((kind, basis, first, last))
        closer = layers
    else:
        k = ec.epoch
        if k:
            for basis in (BASIS_X, BASIS_Z):
                windows.append((1, basis, (k - 1) * period + xcfg.c,
                                k * period - 1))
        for basis in (BASIS_X, BASIS_Z):
            windows.append((KIND_A, basis, k * period,
                            k * period + xcfg.c - 1))
        closer = (k + 1) * period - 1
    sections = [Section(kind, basis, wrap_index(first), wrap_index(last),
                        FLAG_NOT_DECODED, 0)
                for kind, basis, first, last in windows]
    rec = Record(round=wrap_index(closer), final=int(ec.final), d=d,
                 abort=0, epoch=ec.epoch, stamp=wrap_stamp(closer),
                 sections=sections)
    return record_beats(rec)


@cocotb.test()
async def test_round_index_wrap(dut):
    """One d = 3 experiment of 32,788 rounds sent as fast as ingest takes
    them, so that the round index passes 32,767 and goes on at 1, then a
    closing packet. BUDGET is the smallest legal value, so every window is
    released not decoded with a limit of 0 at once, and every record is
    built here from the window scheme: its round, epoch and timestamp,
    and the first and last round of each section across the wrap. Every
    record leaves exactly L after its close."""
    bench = await new_bench(dut, "test_round_index_wrap", 9, holds=False)
    d = 3
    xcfg = scaled_cfg(d, budget=BUDGET_MIN, latency=2 * BUDGET_MIN + TAIL)
    await bench.configure(xcfg)
    await clear_sticky(bench)
    counts = dict(records=0, sections=0, wrapped=0)
    problems = []

    def check(item, obs):
        ec = item.ec
        layers = ec.rounds
        want = wrap_record(ec, xcfg, layers)
        counts["records"] += 1
        counts["sections"] += ec.sections
        bench.sb.tally["sections"] += ec.sections
        bench.sb.tally["not_decoded"] += ec.sections
        bench.sb.tally["records"] += 1
        if ec.final:
            bench.sb.tally["experiments"] += 1
        counts["wrapped"] += int(ec.round_index < (ec.epoch + 1) * 6 - 1)
        if obs.beats != want or item.flip not in (None, 0):
            n = next((n for n, (a, b) in enumerate(zip(obs.beats, want))
                      if a != b), min(len(obs.beats), len(want)))
            problems.append(
                f"{ec.name} (round {ec.round_index}): beat {n} of "
                f"{len(obs.beats)} is "
                f"{obs.beats[n] if n < len(obs.beats) else None:#x}, "
                f"expected {want[n] if n < len(want) else None:#x} of "
                f"{len(want)}, flip {item.flip}")
            if len(problems) > 20:
                bench.fail("; ".join(problems[:6]))

    bench.sb.check_record = check
    packets = [Packet([wrap_index(n) | (wrap_stamp(n) << 16), 0],
                      label=f"round {n}") for n in range(WRAP_ROUNDS)]
    packets.append(Packet([wrap_index(WRAP_ROUNDS) | (1 << 15)
                           | (wrap_stamp(WRAP_ROUNDS) << 16), 0],
                          label="closing"))
    bench.send(packets)
    await bench.drain(limit=4_000_000)
    runs = bench.stream.runs
    bench.log.info("records %d, sections %d, records named after the wrap "
                   "%d", counts["records"], counts["sections"],
                   counts["wrapped"])
    if len(runs) != 1 or runs[0].state != "closed" or \
            len(runs[0].packets) != WRAP_ROUNDS + 1:
        bench.fail(f"stream: {[(r.state, len(r.packets)) for r in runs]}")
    if problems:
        bench.fail("; ".join(problems[:6]))
    if not counts["wrapped"]:
        bench.fail("stimulus: no record after the round index wrapped")
    got = await exact_counters(bench, exact_drop=0)
    bench.log.info("counters %s", got)
    finish(bench)


# =============================================================================
# Random mix
# =============================================================================

# CI runs the first twenty of the forty experiments, the same draws, and make
# top-long runs all forty.
MIX_EXPERIMENTS = 40 if os.environ.get("SBQ_LONG") else 20


def mix_config(rng):
    """A legal configuration drawn over the whole register ranges that the
    scaled round period can carry."""
    d = rng.choice([d for d in (3, 5, 7) if d <= D_MAX])
    _, _, scaled_budget = scaled_rates(d)
    budget = rng.choice([scaled_budget, scaled_budget, 300, BUDGET_MIN,
                         2 * scaled_budget])
    latency = 2 * budget + TAIL + rng.choice([0, 320, 560, 1500])
    return scaled_cfg(d, c=rng.randint(1, D_MAX), u=rng.randint(1, D_MAX),
                      w_space=rng.randint(1, WEIGHT_MAX),
                      w_time=rng.randint(1, WEIGHT_MAX), budget=budget,
                      latency=latency, init_basis=rng.randint(0, 1),
                      readout_basis=rng.randint(0, 1))


@cocotb.test()
async def test_random_mix(dut):
    """Forty experiments drawn at random, the first twenty of them in CI:
    distance, C, U, weights, bases, BUDGET from the smallest legal value to
    twice the scaled one, L from its smallest legal value up, length,
    noise up to 5 %, idle cycles inside packets, a random sink, an abort of
    any kind at a random round and cycle in a third of them and a core
    reset at a random cycle in one in eight. Every record agrees with the
    model and leaves exactly L after its close, the closed core drives no
    stream output, holds are explained, and the counters equal the records
    after every experiment that no reset cut."""
    bench = await new_bench(dut, "test_random_mix", 12)
    bench.sb.allow_not_decoded = True
    rng = bench.rng
    summary = []
    for n in range(MIX_EXPERIMENTS):
        xcfg = mix_config(rng)
        period = scaled_rates(xcfg.d)[0]
        rounds = rng.randint(1, 3 * xcfg.period + 3)
        p = rng.choice([0.0, 0.005, 0.02, 0.05])
        exp = generate(xcfg.d, rounds, p, seed=bench.seed + n,
                       init_basis=xcfg.init_basis,
                       readout_basis=xcfg.readout_basis)
        gap = rng.choice([0.0, 0.0, 0.3])
        packets = packets_of(exp, period, gap=gap, label=f"mix{n}")
        kind = rng.choice(ABORT_KINDS) if rng.random() < 0.33 and \
            rounds > 1 else None
        if kind is not None:
            for packet in packets:
                packet.tag.clean = False
            at = rng.randint(1, rounds - 1)
            victim = packets[at]
            index = victim.beats[0] & 0x7FFF
            header = victim.beats[0] & ~0xFFFF
            if kind == "gap":
                victim.beats[0] = header | (index + 1)
            elif kind == "duplicate":
                victim.beats[0] = header | (index - 1)
            elif kind == "restart":
                victim.beats[0] = header
            elif kind == "restart_end":
                victim.beats[0] = header | (1 << 15)
            elif kind in ("early", "restart_short"):
                word = header | (0 if kind == "restart_short" else index)
                victim = Packet([word], at=victim.at, tag=victim.tag)
            elif kind == "missing":
                victim.beats.append(0x5555)
            victim.at += rng.randint(-period // 2, period // 2) if at > 1 \
                else 0
            victim.label = f"mix{n} {kind}"
            packets = packets[:at] + [victim]
            if kind == "restart":
                packets.append(Packet([1 | (1 << 15) | (0x77 << 16), 0]
                                      + [0] * (len(victim.beats) - 2),
                                      at=victim.at + period, tag=victim.tag,
                                      label=f"mix{n} closing after restart"))
        bench.sink.ready_prob = rng.choice([1.0, 1.0, 0.6])
        await bench.configure(xcfg)
        await clear_sticky(bench)
        bench.send(packets)
        reset = rng.random() < 0.125
        if reset:
            span = packets[-1].at - bench.cycle + xcfg.latency
            fall = bench.cycle + rng.randint(1, max(2, span))
            length = rng.randint(8, 20)
            bench.pulse_reset("core", fall, length)
            await bench.wait_cycle(fall)
            bench.syn.queue.clear()
            await bench.wait_cycle(fall + length + FENCE_RISE + RESET_FENCE
                                   + 4)
            while bench.syn.busy():
                await bench.run_cycles(8)
            await bench.wait_core_ready()
            bench.sink.ready_prob = 1.0
            await bench.drain()
            await clear_sticky(bench)
        else:
            await bench.drain()
            bench.sink.ready_prob = 1.0
            await exact_counters(bench)
        summary.append((n, xcfg.d, xcfg.c, xcfg.u, xcfg.budget,
                        xcfg.latency, rounds, p, kind, reset))
    bench.log.info("experiments (n, d, C, U, BUDGET, L, rounds, p, abort, "
                   "reset): %s", summary)
    finish(bench)


# =============================================================================
# Builds
# =============================================================================

# Tests that fail on the current RTL, with their known issues
KNOWN_ISSUES = {}

# The largest L and the round-index wrap each run for over a million
# cycles, so they run outside CI (make top-long).
LONG_TESTS = {"test_config_extremes", "test_round_index_wrap"}

SPEC_TESTS = ["test_reset_closed_outputs", "test_sink_stall_release",
              "test_restart_at_epoch_close", "test_config_extremes",
              "test_abort_every_state", "test_duplicated_share",
              "test_last_err_stages", "test_clear_meets_event",
              "test_retire_sweep", "test_limit_rule", "test_random_mix",
              "test_stall_two_experiments", "test_entry_return_cycle",
              "test_largest_f"]

# The abort sweep sends the same d = 3 experiments on both builds, so at
# D_MAX 5 it runs in make top-long only. In CI the sweep of the D_MAX 3
# build (test_top_spec_dmax3_e2[test_abort_every_state]) covers it.
BUILDS = TopBuilds("test_top_spec", {
    "dmax3_e2": (3, 2, SPEC_TESTS + ["test_round_index_wrap"]),
    "dmax5": (5, 4, SPEC_TESTS,
              [t for t in SPEC_TESTS if t != "test_abort_every_state"]),
}, known=KNOWN_ISSUES, long=LONG_TESTS)

globals().update(BUILDS.pytest_functions())
