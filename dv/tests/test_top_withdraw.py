# =============================================================================
# test_top_withdraw.py : withdrawn and deadline-aborted copies at the top
# =============================================================================

import os
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import (Event, FallingEdge, ReadOnly, RisingEdge,
                             ValueChange)
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_env  # noqa: E402
from sbq_env import (  # noqa: E402
    CLOCK_PS, RESET_GRACE, clear_sticky, generate, packets_of, scaled_cfg)
from sbq_top_build import TopBuilds  # noqa: E402
from test_top_circuit import (  # noqa: E402
    circuit_cfg, circuit_experiment, load_slabs, program, random_slab)
from test_top_circuit import new_bench as circuit_bench  # noqa: E402
from test_top_dispatch import require_decoded  # noqa: E402
from test_top_spec import exact_counters  # noqa: E402
from model.constants import (  # noqa: E402
    ABORT_CYCLES, BASIS_X, BASIS_Z, KIND_A, KIND_B, TAIL)
from model.experiment import GRAPH_CIRCUIT, scaled_rates  # noqa: E402
from model.record import (  # noqa: E402
    FLAG_DUPLICATED, FLAG_MISMATCH, FLAG_NOT_DECODED, FLAG_VOTED)
from model.structs import Types  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "5"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "4"))
ENGINE_MASK = (1 << ENGINES) - 1

# The scheduler judges which copies run some cycles before its abort
# reaches the withdrawn engine, a latency that the specification leaves
# open. A sibling that ran this many cycles before the abort counts as
# running when the withdrawal was chosen.
DECISION_LEAD = 4

# Packet spacing of the compressed experiments, in cycles
FAST = 8


def window_name(kind, basis):
    return f"{'ABF'[kind]} {'XZ'[basis]}"


# =============================================================================
# Engine ports
# =============================================================================

@dataclass
class Copy:
    """One copy of a launch on one engine, as its ports show it."""
    engine: int
    launch: int
    aborts: list = field(default_factory=list)
    results: list = field(default_factory=list)    # (cycle, aborted)
    slab: list = field(default_factory=list)
    hidden: bool = False

    @property
    def result(self):
        return self.results[0][0] if self.results else None

    @property
    def aborted(self):
        return bool(self.results and self.results[0][1])

    @property
    def usable(self):
        return bool(self.results) and not self.results[0][1]

    def running(self, cycle):
        """Dispatched, with no result and no abort up to this cycle."""
        return self.launch <= cycle and (
            self.result is None or self.result > cycle) and \
            not any(a <= cycle for a in self.aborts)


@dataclass
class Launch:
    """Every copy of a window dispatched in one cycle."""
    cycle: int
    kind: int
    basis: int
    win: int
    graph: int
    d: int
    layers: int
    limit: int
    copies: dict = field(default_factory=dict)

    @property
    def key(self):
        return (self.kind, self.basis, self.d, self.layers)

    @property
    def usable(self):
        return [c.engine for c in self.copies.values() if c.usable]

    def describe(self):
        parts = []
        for e, c in sorted(self.copies.items()):
            result = "no result" if not c.results else \
                f"result {c.result}{' aborted' if c.aborted else ''}"
            aborts = f", aborts {c.aborts}" if c.aborts else ""
            hidden = ", held" if c.hidden else ""
            parts.append(f"engine {e} {result}{aborts}{hidden}")
        return (f"{window_name(self.kind, self.basis)} d {self.d} launched "
                f"in {self.cycle} with limit {self.limit}: "
                + "; ".join(parts))


class CopyWatch:
    """Dispatch, abort, result and slab-beat cycles at the ports of every
    engine, in the cycle numbering of the bench. A held copy (hold_rule)
    has its result hidden with idle_o low, as an engine that hangs, until
    abort_i rises, and then answers with an aborted result `delay` cycles
    after the abort."""

    def __init__(self, bench, dut):
        self.bench = bench
        self.dut = dut
        self.engines = [dut.g_engine[e].u_engine for e in range(ENGINES)]
        types = Types(bench.cfg)
        self.dispatch_t = types["dispatch_t"]
        self.aborted_bit = 1 << types["result_t"].offsets()["aborted"][0]
        self.hold_rule = None
        self.delay = 1
        self.holding = [False] * ENGINES
        self.clear()
        self.tasks = []
        self.tasks += [cocotb.start_soon(self._run(e))
                       for e in range(ENGINES)]
        self.tasks += [cocotb.start_soon(self._hold(e))
                       for e in range(ENGINES)]

    def cycle(self):
        now = int(get_sim_time(unit="ps"))
        return (now - self.bench.t_start) // CLOCK_PS

    def clear(self):
        self.launches = {}
        self.current = [None] * ENGINES
        self.problems = []

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def ordered(self):
        return [self.launches[key] for key in sorted(self.launches)]

    async def _wake(self, port, event):
        while True:
            await RisingEdge(port)
            event.set()

    async def _run(self, e):
        """Samples one engine in every cycle in which one of its watched
        ports is high, and sleeps until one rises otherwise."""
        eng = self.engines[e]
        ports = (eng.dispatch_valid_i, eng.abort_i, eng.result_valid_o,
                 eng.slab_valid_i)
        wake = Event()
        self.tasks += [cocotb.start_soon(self._wake(port, wake))
                       for port in ports]
        falling = FallingEdge(self.dut.clk_i)
        read_only = ReadOnly()
        while True:
            if not any(int(port.value) for port in ports) and \
                    not self.holding[e]:
                await wake.wait()
            wake.clear()
            await falling
            k = self.cycle()
            await read_only
            if int(eng.dispatch_valid_i.value):
                self._dispatch(k, e, eng)
            copy = self.current[e]
            if copy is None:
                continue
            if int(eng.abort_i.value):
                copy.aborts.append(k)
            if int(eng.result_valid_o.value):
                value = int(eng.result_o.value)
                copy.results.append((k, int(bool(value & self.aborted_bit))))
            if int(eng.slab_valid_i.value):
                copy.slab.append(k)

    def _dispatch(self, k, e, eng):
        fields = self.dispatch_t.unpack(int(eng.dispatch_i.value),
                                        nested=False)
        before = self.current[e]
        if before is not None and not before.results:
            self.problems.append(
                f"engine {e} dispatched in cycle {k} while its copy "
                f"launched in {before.launch} had given no result")
        if not int(eng.idle_o.value):
            self.problems.append(f"engine {e} dispatched in cycle {k} with "
                                 "idle_o low")
        key = (k, fields["kind"], fields["basis"], fields["win"])
        launch = self.launches.setdefault(key, Launch(
            k, fields["kind"], fields["basis"], fields["win"],
            fields["graph"], fields["d"], fields["layers"],
            fields["limit"]))
        copy = Copy(e, k)
        launch.copies[e] = copy
        self.current[e] = copy

    async def _hold(self, e):
        eng = self.engines[e]
        clk = self.dut.clk_i
        while True:
            await ValueChange(eng.result_valid_o)
            copy = self.current[e]
            if not int(eng.result_valid_o.value) or copy is None or \
                    self.hold_rule is None or not self.hold_rule(copy):
                continue
            value = int(eng.result_o.value)
            if value & self.aborted_bit:
                continue
            eng.result_valid_o.value = Force(0)
            eng.idle_o.value = Force(0)
            copy.hidden = True
            self.holding[e] = True
            while True:
                await FallingEdge(clk)
                await ReadOnly()
                if int(eng.abort_i.value):
                    break
            for _ in range(self.delay):
                await FallingEdge(clk)
            eng.result_o.value = Force(value | self.aborted_bit)
            eng.result_valid_o.value = Force(1)
            await FallingEdge(clk)
            eng.result_valid_o.value = Force(0)
            for _ in range(8):
                await FallingEdge(clk)
            eng.result_o.value = Release()
            eng.result_valid_o.value = Release()
            eng.idle_o.value = Release()
            self.holding[e] = False


def launch_holding(watch, copy):
    """The launch of a copy."""
    for launch in watch.launches.values():
        if launch.copies.get(copy.engine) is copy:
            return launch
    return None


# =============================================================================
# Windows of the records and their launches
# =============================================================================

@dataclass
class View:
    """A record section with the launch of its window."""
    ec: object
    sec: object
    case: object
    deadline: int
    launch: Launch = None

    @property
    def name(self):
        return f"{self.ec.name} {self.case.name}"

    @property
    def key(self):
        return (self.case.kind, self.case.basis, self.ec.run.xcfg.d,
                self.case.desc.layers)


def window_views(bench, watch, since):
    """Every section of the records closed from cycle `since` with the
    launch of its window: the first unmatched launch of its kind, basis,
    distance and layer count after its epoch's close and by its deadline,
    windows taken in deadline order. No window in these tests loses its
    last copy to anything but its deadline, so none is launched twice,
    and a launch left over is reported."""
    views = []
    for ec, rec, pred in bench.sb.checked:
        if ec.t_close < since:
            continue
        budget = ec.run.xcfg.budget
        for sec, case in zip(rec.sections, pred.windows):
            deadline = ec.release - TAIL - (budget if case.kind == KIND_A
                                            else 0)
            views.append(View(ec, sec, case, deadline))
    launches = [la for la in watch.ordered() if la.cycle >= since]
    used = set()
    for view in sorted(views, key=lambda v: (v.deadline, v.case.basis)):
        for launch in launches:
            if id(launch) in used or launch.key != view.key:
                continue
            if view.ec.t_close < launch.cycle <= view.deadline:
                view.launch = launch
                used.add(id(launch))
                break
    left = [la for la in launches if id(la) not in used]
    return views, left


def slab_words(d):
    return (d + 1) * ((D_MAX + 1) // 2)


def copy_problems(watch):
    """Every copy against the engine protocol: one result pulse per
    dispatch, the aborted bit exactly when an abort came before the pulse
    (an abort in the cycle in which the engine forms its result wins, one
    in the cycle of the pulse or later is ignored), the aborted result
    within AbortCycles of the abort, and a slab stream to every copy of a
    circuit-level window in the cycles after its dispatch, and to no
    other copy."""
    problems = list(watch.problems)
    for launch in watch.ordered():
        for e, copy in sorted(launch.copies.items()):
            name = f"{window_name(launch.kind, launch.basis)} launched in " \
                f"{launch.cycle}, engine {e}"
            if len(copy.results) != 1:
                problems.append(f"{name}: result pulses in {copy.results}, "
                                "expected exactly one")
                continue
            early = [a for a in copy.aborts if a < copy.result]
            if early and not copy.aborted:
                problems.append(f"{name}: abort in cycle {early[0]} before "
                                f"its result pulse in {copy.result}, which "
                                "carries no aborted bit")
            if copy.aborted and not early:
                problems.append(f"{name}: aborted result in {copy.result} "
                                "with no abort before it")
            if early and copy.aborted and \
                    copy.result - early[0] > ABORT_CYCLES:
                late = copy.result - early[0]
                problems.append(f"{name}: aborted result {late} cycles "
                                f"after the abort in {early[0]}, more than "
                                "AbortCycles")
            if launch.graph == GRAPH_CIRCUIT:
                words = slab_words(launch.d)
                want = list(range(launch.cycle + 3,
                                  launch.cycle + words + 3))
                if copy.slab != want:
                    problems.append(
                        f"{name}: slab beats in {copy.slab[:3]}..."
                        f"{copy.slab[-2:]} ({len(copy.slab)}), expected "
                        f"cycles {want[0]} to {want[-1]}")
            elif copy.slab:
                problems.append(f"{name}: slab beats in {copy.slab[:4]} on "
                                "a phenomenological copy")
    return problems


def window_problems(views, left):
    """Every window against the duplicate checking rules: its duplicated
    and voted flags from the copies that delivered without the aborted
    bit, its own not-decoded flag when none did, no mismatch, and no
    withdrawal before its deadline unless another of its copies still
    ran. A copy still running at its window's deadline is aborted in the
    deadline cycle itself, because the record assembly bound counts
    AbortCycles from the deadline."""
    problems = [f"launch matched to no window: {la.describe()}"
                for la in left]
    for view in views:
        sec = view.sec
        launch = view.launch
        if launch is None:
            if not sec.flags & FLAG_NOT_DECODED or sec.limit != 0:
                problems.append(f"{view.name}: no launch seen, but flags "
                                f"{sec.flags:06b} and limit {sec.limit}")
            continue
        usable = len(launch.usable)
        want = (FLAG_DUPLICATED if usable >= 2 else 0) | \
            (FLAG_VOTED if usable == 3 else 0)
        got = sec.flags & (FLAG_DUPLICATED | FLAG_VOTED | FLAG_MISMATCH)
        if got != want:
            problems.append(f"{view.name}: flags {sec.flags:06b} with "
                            f"{usable} usable copies ({launch.describe()})")
        own = view.case.not_decoded
        if own != (usable == 0):
            problems.append(f"{view.name}: {'' if own else 'not '}released "
                            f"not decoded with {usable} usable copies "
                            f"({launch.describe()})")
        if usable and sec.limit != launch.limit:
            problems.append(f"{view.name}: section limit {sec.limit}, the "
                            f"launch ran with {launch.limit}")
        for e, copy in launch.copies.items():
            early = [a for a in copy.aborts if copy.result is None or
                     a < copy.result]
            late = copy.result is None or copy.result > view.deadline
            if copy.running(view.deadline - 1) and late and \
                    view.deadline not in copy.aborts:
                problems.append(
                    f"{view.name}: copy on engine {e} still running at its "
                    f"deadline {view.deadline} got no abort in that cycle "
                    f"({launch.describe()})")
            if not early or early[0] >= view.deadline:
                continue
            chosen = early[0] - DECISION_LEAD
            if not any(other.running(chosen) for n, other in
                       launch.copies.items() if n != e):
                problems.append(
                    f"{view.name}: copy on engine {e} withdrawn in cycle "
                    f"{early[0]}, before the deadline {view.deadline}, with "
                    f"no other copy running ({launch.describe()})")
    return problems


def report(bench, views):
    for view in views:
        where = view.launch.describe() if view.launch else "not launched"
        bench.log.info("%s: flags %s limit %d deadline %d; %s", view.name,
                       f"{view.sec.flags:06b}", view.sec.limit, view.deadline,
                       where)


# =============================================================================
# Trials from a fresh core
# =============================================================================

async def fresh_core(bench):
    """Core reset, every engine enabled and scrubbed, status and counters
    cleared, so that a trial sent from the same cycle after it runs alike
    until its stimulus differs."""
    fall = bench.cycle + 4
    bench.pulse_reset("core", fall, 12)
    await bench.wait_cycle(fall + 12 + RESET_GRACE)
    await bench.write("ENG_EN", ENGINE_MASK)
    await bench.wait_core_ready()
    await clear_sticky(bench)
    await bench.run_cycles(8)


async def trial_checks(bench, watch, since, name):
    """Copy and window problems of one trial, the exact counters and
    STATUS.backstop; returns the views and the problems."""
    views, left = window_views(bench, watch, since)
    report(bench, views)
    problems = copy_problems(watch) + window_problems(views, left)
    await bench.run_cycles(16)
    try:
        await exact_counters(bench, exact_drop=0)
    except AssertionError as error:
        bench.errors.clear()
        problems.append(str(error).splitlines()[0])
    return views, [f"{name}: {p}" for p in problems]


# =============================================================================
# 1. A withdrawal against the result pulse of the copy it withdraws
# =============================================================================

# E0 is a d = 5 experiment whose A_0 windows run on two copies each, closed
# right after A_0. E1 and E2 are d = 3 experiments of a round 0 and a closing
# packet, so their F windows are ready at the closing beat and, with every
# engine busy, each withdraws a copy. With E1 early, one F window of E0 runs
# on three copies, which E2 then withdraws from.
MEET_SEEDS = (5, 6, 7)
MEET_RATE = 0.02
MEET_CFG = (scaled_cfg(5), scaled_cfg(3, budget=300, latency=840))

# Offsets of a withdrawal's abort from the natural result pulse of the
# copy it withdraws. The offsets past 0 find the copies delivered, so the
# scheduler withdraws nothing there.
PAIR_OFFSETS = (-3, -2, -1, 0, 1)

# cycles before the natural result at which the learning runs withdraw
EARLY = 60


def meet_packets(closes):
    """Packets of E0 from relative cycle 0, then of E1 and E2 with their
    closing tlast offered for the cycles in closes (None leaves one
    out)."""
    e0 = generate(5, MEET_CFG[0].period, MEET_RATE, seed=MEET_SEEDS[0])
    packets = packets_of(e0, FAST, label="E0")
    for n, close in enumerate(closes):
        if close is None:
            continue
        exp = generate(3, 1, MEET_RATE, seed=MEET_SEEDS[n + 1])
        pair = packets_of(exp, FAST, label=f"E{n + 1}")
        pair[0].at = close - 40
        pair[1].at = close - len(pair[1].beats) + 1
        packets += pair
    return packets


async def meet_trial(bench, watch, name, *closes):
    """One trial from a fresh core; returns the start cycle, the closing
    cycles of E1 and E2 from the start, the views and the problems."""
    await fresh_core(bench)
    await bench.configure(MEET_CFG[0])
    watch.clear()
    start = bench.cycle + 32
    packets = meet_packets(closes)
    bench.send(packets, start)
    while len(packets[0].accepted) < len(packets[0].beats):
        await bench.run_cycles(2)
    await bench.configure(MEET_CFG[1])
    await bench.drain()
    views, problems = await trial_checks(bench, watch, start, name)
    shut = [p.accepted[-1] - start for p in packets
            if p.label.startswith("E") and p.label.endswith("closing")
            and not p.label.startswith("E0")]
    return start, shut, views, problems


def launch_of(views, run, name):
    """Launch of window `name` of the run-th experiment of a trial."""
    numbers = sorted({view.ec.run.number for view in views})
    for view in views:
        if view.ec.run.number == numbers[run] and view.case.name == name:
            return view.launch
    return None


def withdrawals(launch, start):
    """(abort, natural result) from the start of every withdrawn copy of a
    launch, the natural result taken from a copy that was not aborted."""
    kept = [c.result for c in launch.copies.values() if not c.aborts]
    if not kept:
        return []
    return sorted((c.aborts[0] - start, kept[0] - start)
                  for c in launch.copies.values() if c.aborts)


async def aimed_trial(bench, watch, failures, name, target, offset,
                      closes_of, close, which=0):
    """Trials from a fresh core until withdrawal `which` (0 the first) from
    window `target` of E0 lands `offset` cycles from its natural result
    pulse, moving the closing cycle by what the last trial missed by,
    three at most, because the cycles from a closing beat to the
    withdrawal depend on what the scheduler is doing then. Returns the offsets of the
    withdrawals from the natural result and the usable copies of the
    last trial."""
    for attempt in range(3):
        start, _, views, problems = await meet_trial(
            bench, watch, f"{name} (trial {attempt + 1})", *closes_of(close))
        failures += problems
        launch = launch_of(views, 0, target)
        if launch is None:
            bench.fail(f"stimulus: {target} of E0 not launched")
        found = [a - r for a, r in withdrawals(launch, start)]
        if len(found) > which and found[which] == offset or \
                len(found) <= which and offset > 0:
            break
        close += offset - found[which] if len(found) > which else -4
    bench.log.info("%s: withdrawals at %s from the natural result, %d "
                   "usable copies", name, found, len(launch.usable))
    return found, len(launch.usable)


def withdrawals_any(launch, start):
    """First abort of every withdrawn copy of a launch, from the start."""
    if launch is None:
        return []
    return sorted(c.aborts[0] - start for c in launch.copies.values()
                  if c.aborts)


@cocotb.test()
async def test_withdraw_meets_result(dut):
    """Withdrawals whose abort reaches the withdrawn copy from three cycles
    before to one after the cycle of its natural result pulse, on a window
    of two copies (A_0 Z of E0), and two withdrawals a pick apart on a
    window of three (an F window of E0), swept so that none, one or both
    of them come before the pulse. An abort in the cycle in which the
    engine forms its result, or earlier, wins: the pulse carries the
    aborted bit and the copy is not compared. One in the cycle of the
    pulse or later is ignored and the copy is compared like any other, so
    the section shows one, two or three usable copies. Every record leaves
    at exactly T_close + L and equals the model, the copy counters equal
    the flags, and each withdrawn engine takes its next window only after
    its result."""
    bench = await sbq_env.new_bench(dut, "test_withdraw_meets_result", 1)
    bench.apb.max_gap = 0
    watch = CopyWatch(bench, dut)
    failures = []

    # natural result of A_0 Z with E1 after every E0 window
    start, _, views, problems = await meet_trial(bench, watch, "late E1",
                                                 3000)
    failures += problems
    a0z = launch_of(views, 0, "A_0Z")
    if a0z is None or len(a0z.copies) != 2:
        bench.fail(f"stimulus: A_0 Z of E0 not on two copies: "
                   f"{a0z.describe() if a0z else 'no launch'}")
    natural = a0z.copies[min(a0z.copies)].result - start

    # pair sweep
    pair = {}
    close = natural - EARLY
    for offset in PAIR_OFFSETS:
        found, usable = await aimed_trial(
            bench, watch, failures, f"A_0 Z withdrawn at {offset:+d}",
            "A_0Z", offset, lambda c: (c,), close + offset)
        for hit in found:
            pair[hit] = usable
    bench.log.info("pair sweep, abort offset from the natural result: usable "
                   "copies %s", sorted(pair.items()))
    if {-2, -1, 0} - set(pair):
        failures.append(f"stimulus: pair sweep met the natural result at "
                        f"offsets {sorted(pair)}, not at -2, -1 and 0")

    # the window of three copies, with E1 early and E2 late: E1's F windows
    # then finish before A_0 Z, so that an F window of E0 finds three idle
    # engines
    early = natural - EARLY - 30
    start, _, views, problems = await meet_trial(bench, watch, "late E2",
                                                 early, 3000)
    failures += problems
    first = min(view.ec.run.number for view in views)
    voted = [view for view in views if view.ec.run.number == first and
             view.launch is not None and len(view.launch.copies) == 3]
    if not voted:
        bench.fail("stimulus: no window of E0 on three copies with E1 early")
    target = voted[0].case.name
    natural = min(c.result for c in voted[0].launch.copies.values()) - start

    # vote sweep: the second withdrawal at -2, -1 and 0 from the result,
    # the first one before it, then the first one at -1 and 0
    vote = []
    for offset, which in ((-2, 1), (-1, 1), (0, 1), (-1, 0), (0, 0)):
        found, usable = await aimed_trial(
            bench, watch, failures,
            f"{target} withdrawal {which + 1} at {offset:+d}", target,
            offset, lambda c: (early, c), natural + offset - EARLY - 8 * which,
            which)
        vote.append((found, usable))
    bench.log.info("vote sweep, withdrawals from the natural result and "
                   "usable copies: %s", vote)
    if {usable for _, usable in vote} != {1, 2, 3}:
        failures.append(f"stimulus: vote sweep ended with usable copies "
                        f"{vote}, not each of 1, 2 and 3")
    watch.stop()
    if failures:
        bench.fail(f"{len(failures)} problems: " + " | ".join(failures[:8]))


# =============================================================================
# 2. A withdrawal beside the deadline abort of the other copies
# =============================================================================

# offsets of E1's first withdrawal from the deadline abort of A_0 of E0
DEADLINE_OFFSETS = (-6, -2, -1, 0, 1)


def held_a0(watch, copy):
    """Copies of the A_0 windows of E0 (d = 5) hang until aborted."""
    launch = launch_holding(watch, copy)
    return launch is not None and launch.kind == KIND_A and launch.d == 5


@cocotb.test()
async def test_withdraw_near_deadline(dut):
    """Every copy of the A_0 windows of E0 hangs until it is aborted and
    answers AbortCycles after the abort, the latest that the engine
    reference allows. E1's F windows, ready at its closing beat, find every
    engine busy and withdraw an extra copy of A_0 Z, from six cycles
    before to one after the deadline abort of the other copies. Each A_0 window then has no usable copy and is released not
    decoded with empty masks, the F windows of E0 carry that flag and are
    decoded, E1 is decoded, every record leaves at exactly T_close + L
    and equals the model, and no withdrawn or aborted engine takes a
    window before its aborted result."""
    bench = await sbq_env.new_bench(dut, "test_withdraw_near_deadline", 2)
    bench.apb.max_gap = 0
    bench.sb.allow_not_decoded = True
    bench.sb.allow_lost = True
    bench.sb.require_decoded = ("F_0X", "F_0Z")
    watch = CopyWatch(bench, dut)
    watch.hold_rule = lambda copy: held_a0(watch, copy)
    watch.delay = ABORT_CYCLES
    failures = []

    # deadline aborts with E1 late, then the lead to E1's withdrawal
    start, _, views, problems = await meet_trial(bench, watch, "late E1",
                                                 3000)
    failures += problems
    a0z = launch_of(views, 0, "A_0Z")
    deadline = [v.deadline for v in views if v.launch is a0z][0] - start
    start, shut, views, problems = await meet_trial(
        bench, watch, "early E1", deadline - 200)
    failures += problems
    aborts = sorted(c.aborts[0] - start for v in views if v.launch
                    for c in v.launch.copies.values()
                    if c.aborts and c.aborts[0] - start < deadline)
    if not aborts:
        bench.fail("stimulus: E1 withdrew no copy of A_0")
    lead = aborts[0] - shut[0]
    bench.log.info("A_0 deadline %d, E1 closed %d, withdrawals %s, lead %d",
                   deadline, shut[0], aborts, lead)

    seen = []
    for offset in DEADLINE_OFFSETS:
        start, shut, views, problems = await meet_trial(
            bench, watch, f"E1 withdraws at {offset:+d} from the deadline",
            deadline + offset - lead)
        failures += problems
        hits = sorted(a - start - deadline for v in views if v.launch and
                      v.launch.kind == KIND_A
                      for c in v.launch.copies.values() for a in c.aborts
                      if a - start != deadline)
        seen += hits
        bench.log.info("withdrawals at %s from the deadline of A_0", hits)
        for name in ("A_0X", "A_0Z"):
            launch = launch_of(views, 0, name)
            if launch is None or launch.usable:
                failures.append(f"withdrawal at {offset:+d}: {name} of E0 "
                                f"with a usable copy or no launch: "
                                f"{launch.describe() if launch else ''}")
    if {-2, -1} - set(seen):
        failures.append(f"stimulus: withdrawals at {sorted(set(seen))} from "
                        f"the deadline of A_0, not at -2 and -1")
    watch.stop()
    if failures:
        bench.fail(f"{len(failures)} problems: " + " | ".join(failures[:8]))


# =============================================================================
# 3. Deadline aborts of duplicated B and F windows
# =============================================================================

def tail_hold(watch, copy):
    """Copies that hang until their deadline abort: the copy of B X on the
    higher engine, both copies of B Z, and every copy of the F windows of
    the d = 3 experiment."""
    launch = launch_holding(watch, copy)
    if launch is None or launch.kind == KIND_A:
        return False
    if launch.kind == KIND_B:
        return launch.basis == BASIS_Z or copy.engine == max(launch.copies)
    return launch.d == 3


@cocotb.test()
async def test_deadline_abort_copies(dut):
    """A d = 5 experiment at the scaled round period whose B_0 windows run
    on two copies each, and a d = 3 experiment of three rounds whose two F
    windows run on two copies each. One copy of B_0 X, both copies of
    B_0 Z and every copy of the F windows hang until the deadline abort
    (release cycle minus Tail) and answer AbortCycles after it, the
    latest that the engine reference allows. The abort reaches every such
    copy in the deadline cycle. B_0 X is decoded from its other copy
    without the duplicated flag, B_0 Z and the F windows are released not
    decoded with empty masks, and the records, assembled in the Tail after
    the deadline, leave complete at exactly T_close + L and equal the
    model. The window, copy and not-decoded counters equal the
    sections."""
    bench = await sbq_env.new_bench(dut, "test_deadline_abort_copies", 3)
    bench.sb.allow_not_decoded = True
    bench.sb.allow_lost = True
    watch = CopyWatch(bench, dut)
    watch.hold_rule = lambda copy: tail_hold(watch, copy)
    watch.delay = ABORT_CYCLES
    await clear_sticky(bench)
    start = bench.cycle + 8

    # B_0 held; the closing packet after the deadline of B_0
    xcfg = scaled_cfg(5)
    await bench.configure(xcfg)
    exp = generate(5, 2 * xcfg.period + 1, 0.01, seed=bench.seed)
    packets = packets_of(exp, scaled_rates(5)[0], label="B")
    packets[-1].at += xcfg.latency
    bench.send(packets)
    while not packets[-1].accepted:
        await bench.run_cycles(16)
    await bench.run_cycles(xcfg.budget)

    # F alone held, once the F windows of the first experiment are done
    xcfg = scaled_cfg(3)
    await bench.configure(xcfg)
    exp = generate(3, 3, 0.02, seed=bench.seed + 1)
    bench.send(packets_of(exp, FAST, label="F"))
    await bench.drain()
    views, problems = await trial_checks(bench, watch, start, "tail")
    watch.stop()

    want = {(5, "B_0X"): 1, (5, "B_0Z"): 0, (3, "F_0X"): 0, (3, "F_0Z"): 0}
    for view in views:
        key = (view.ec.run.xcfg.d, view.case.name)
        if key not in want:
            continue
        launch = view.launch
        if launch is None or len(launch.copies) != 2:
            bench.fail(f"stimulus: {view.name} not launched on two copies: "
                       f"{launch.describe() if launch else 'none'}")
        if len(launch.usable) != want[key]:
            problems.append(f"{view.name}: {len(launch.usable)} usable "
                            f"copies, expected {want[key]}")
    if problems:
        bench.fail(f"{len(problems)} problems: " + " | ".join(problems[:8]))


# =============================================================================
# 4. Withdrawals while a slab stream runs
# =============================================================================

# The lead is a circuit-level d = D_MAX experiment of one round and its
# closing packet, so its F windows are ready at the close and run on two
# copies each with their slab streams side by side. The target is a
# phenomenological d = 3 experiment with C = U = 1, whose round 1 closes
# its A_0 windows, and each of them withdraws a copy of the lead's F
# windows.
SLAB_LEAD = dict(budget=400, latency=2 * 400 + TAIL)
SLAB_SEEDS = (11, 12)
SLAB_RATE = 0.002

# offsets of the first withdrawal from the dispatch of the lead's F Z,
# whose slab beats come in its cycles 3 to words + 2
SLAB_OFFSETS = (12, 60, "last", "after")


async def slab_trial(bench, watch, name, close):
    """One lead and target pair from a fresh core, the target's round 1
    offered so that its tlast is accepted in relative cycle `close`."""
    await fresh_core(bench)
    lead_cfg = circuit_cfg(D_MAX, 0, **SLAB_LEAD)
    await program(bench, lead_cfg)
    watch.clear()
    start = bench.cycle + 32
    lead = circuit_experiment(D_MAX, 1, SLAB_RATE, SLAB_SEEDS[0]).exp
    packets = packets_of(lead, FAST, label="lead")
    target = generate(3, 2, 0.02, seed=SLAB_SEEDS[1])
    pair = packets_of(target, FAST, closing=False, label="target")
    pair[0].at = close - 40
    pair[1].at = close - len(pair[1].beats) + 1
    end = packets_of(target, FAST, label="target")[-1]
    end.at = close + 400
    bench.send(packets + pair + [end], start)
    while len(packets[0].accepted) < len(packets[0].beats):
        await bench.run_cycles(2)
    await program(bench, scaled_cfg(3, c=1, u=1))
    await bench.drain()
    views, problems = await trial_checks(bench, watch, start, name)
    shut = pair[1].accepted[-1] - start
    return start, shut, views, problems


def lead_fz(views):
    return launch_of(views, 0, "F_0Z")


@cocotb.test()
async def test_withdraw_slab_stream(dut):
    """Circuit mode at d = D_MAX: the target's A_0 windows withdraw an extra
    copy of each F window of the lead, from a few cycles after the F Z
    dispatch, while its slab stream runs, to after the stream's last beat.
    Every copy, the withdrawn ones included, receives the whole slab
    stream in cycles 3 to words + 2 after its dispatch, and a withdrawn
    engine takes its next window only after its result and the end of
    that stream, so no slab beat reaches a phenomenological copy. The
    lead's F windows are decoded from their remaining copies with the
    slab they latched, the target is decoded, and every record leaves at
    exactly T_close + L and equals the model."""
    bench = await circuit_bench(dut, "test_withdraw_slab_stream", 4)
    bench.apb.max_gap = 0
    require_decoded(bench)
    await load_slabs(bench, 0, (random_slab(bench.rng),
                                random_slab(bench.rng)))
    watch = CopyWatch(bench, dut)
    failures = []
    words = slab_words(D_MAX)

    start, _, views, problems = await slab_trial(bench, watch, "late target",
                                                 3000)
    failures += problems
    fz = lead_fz(views)
    if fz is None or len(fz.copies) != 2 or fz.graph != GRAPH_CIRCUIT:
        bench.fail(f"stimulus: the lead's F Z not on two circuit-level "
                   f"copies: {fz.describe() if fz else 'no launch'}")
    dispatch = fz.cycle - start
    start, shut, views, problems = await slab_trial(
        bench, watch, "early target", dispatch + 20)
    failures += problems
    hits = withdrawals_any(lead_fz(views), start)
    if not hits:
        bench.fail("stimulus: the target withdrew no copy of the lead's F Z")
    lead = hits[0] - shut
    bench.log.info("lead F Z dispatched %d, target closed %d, first "
                   "withdrawal %d, lead %d", dispatch, shut, hits[0], lead)

    seen = []
    for offset in SLAB_OFFSETS:
        want = {"last": words + 2, "after": words + 6}.get(offset, offset)
        close = dispatch + want - lead
        for attempt in range(3):
            start, shut, views, problems = await slab_trial(
                bench, watch, f"withdrawal at +{want} from the F Z dispatch",
                close)
            failures += problems
            launch = lead_fz(views)
            hits = withdrawals_any(launch, start)
            got = hits[0] - (launch.cycle - start) if hits else None
            if got == want:
                break
            close += want - got if got is not None else -4
        seen.append(got)
        bench.log.info("withdrawal from F Z at +%s from its dispatch: %s",
                       got, launch.describe())
    bench.log.info("withdrawals from the F Z dispatch: %s", seen)
    if words + 2 not in seen or not any(s is not None and s < words
                                       for s in seen):
        failures.append(f"stimulus: withdrawals at {seen} from the F Z "
                        f"dispatch, none within its slab stream or none at "
                        f"its last beat (+{words + 2})")
    watch.stop()
    bench.sync()
    if failures:
        bench.fail(f"{len(failures)} problems: " + " | ".join(failures[:8]))


# =============================================================================
# 5. Many withdrawals at d = 11
# =============================================================================

# From epoch 2 on, each epoch's closing round waits until the B windows of
# both bases made ready since the last close are launched, and then a
# random delay of up to MANY_DELAY cycles, so that the A windows it closes
# withdraw extra copies of those B windows, at spread offsets from their
# results. BUDGET and L are cut to 1,500 and 3,240 so that the release
# entries let sixteen epochs close in a short run.
MANY_EPOCHS = 16
MANY_CFG = dict(budget=1500, latency=2 * 1500 + TAIL)
MANY_DELAY = 40
MANY_RATE = 0.003


async def b_launched(bench, watch, after, limit=2000):
    """Waits until a B window of each basis has been launched after cycle
    `after`; returns False when that did not come within `limit`
    cycles."""
    deadline = bench.cycle + limit
    while bench.cycle < deadline:
        bases = {la.basis for la in watch.launches.values()
                 if la.kind == KIND_B and la.cycle > after}
        if bases == {BASIS_X, BASIS_Z}:
            return True
        await bench.run_cycles(1)
    return False


@cocotb.test()
async def test_withdraw_many_d11(dut):
    """A d = 11 experiment of sixteen epochs on four engines with C = U = 11,
    BUDGET 1,500 and L 3,240, at 0.3 % noise, its rounds back to back.
    From epoch 2 on, the closing round of each epoch is held until the B
    windows made ready since the last close are launched, then sent after
    a random delay, so that the A windows it closes withdraw extra B
    copies, at least one per two epochs and some in the cycles before a
    copy's result. Every copy follows the engine protocol, every section's
    copy flags follow its usable copies, no window is released not
    decoded, and every record leaves at exactly T_close + L and equals the
    model."""
    bench = await sbq_env.new_bench(dut, "test_withdraw_many_d11", 5)
    require_decoded(bench)
    watch = CopyWatch(bench, dut)
    xcfg = scaled_cfg(11, **MANY_CFG)
    await bench.configure(xcfg)
    await clear_sticky(bench)
    start = bench.cycle + 8
    exp = generate(11, MANY_EPOCHS * xcfg.period + 1, MANY_RATE,
                   seed=bench.seed)
    packets = packets_of(exp, FAST, label="d11")
    for packet in packets:
        packet.at = None
    closes = [xcfg.period - 1] + [k * xcfg.period + xcfg.c + xcfg.u - 1
                                  for k in range(1, MANY_EPOCHS)]
    sent = 0
    waits = []
    for k, close in enumerate(closes):
        bench.send(packets[sent:close], start if k == 0 else None)
        sent = close
        if k >= 2:
            launched = await b_launched(bench, watch, closed)
            delay = bench.rng.randrange(MANY_DELAY)
            waits.append((launched, delay))
            await bench.run_cycles(delay)
        bench.send([packets[close]])
        sent = close + 1
        while len(packets[close].accepted) < len(packets[close].beats):
            await bench.run_cycles(2)
        closed = packets[close].accepted[-1]
    bench.send(packets[sent:])
    await bench.drain()
    views, problems = await trial_checks(bench, watch, start, "d = 11")
    watch.stop()

    near = []
    count = 0
    for view in views:
        launch = view.launch
        if launch is None:
            continue
        kept = [c.result for c in launch.copies.values() if not c.aborts]
        for copy in launch.copies.values():
            if copy.aborts and copy.aborts[0] < view.deadline:
                count += 1
                if kept:
                    near.append(copy.aborts[0] - kept[0])
    bench.log.info("epoch closes held for the B launches and delayed: %s; "
                   "%d withdrawals, at %s from the result of a kept copy",
                   waits, count, sorted(near))
    if count < MANY_EPOCHS // 2:
        problems.append(f"stimulus: {count} withdrawals in {MANY_EPOCHS} "
                        "epochs")
    if problems:
        bench.fail(f"{len(problems)} problems: " + " | ".join(problems[:8]))


# =============================================================================
# Builds
# =============================================================================

KNOWN_ISSUES = {}

BUILDS = TopBuilds("test_top_withdraw", {
    "dmax5": (5, 4, ["test_withdraw_meets_result",
                     "test_withdraw_near_deadline",
                     "test_deadline_abort_copies"]),
    "default": (11, 4, ["test_withdraw_slab_stream",
                        "test_withdraw_many_d11"]),
}, known=KNOWN_ISSUES)

globals().update(BUILDS.pytest_functions())
