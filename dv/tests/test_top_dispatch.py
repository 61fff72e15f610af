# =============================================================================
# test_top_dispatch.py : dispatch beside slab streams at the top
# =============================================================================

import os
import sys
from dataclasses import dataclass, field
from pathlib import Path
from types import SimpleNamespace

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_env  # noqa: E402
from sbq_env import CLOCK_PS, STATUS_BIT, Packet, clear_sticky  # noqa: E402
from sbq_top_build import TopBuilds  # noqa: E402
from test_top_circuit import (  # noqa: E402
    DENSE_RATE, circuit_cfg, circuit_experiment, class_slab,
    expect, experiments_decoded, load_slabs, new_bench, offline, program,
    random_slab)
from model.constants import (  # noqa: E402
    BASIS_X, BASIS_Z, KIND_A, KIND_B, KIND_F)
from model.experiment import (  # noqa: E402
    GRAPH_CIRCUIT, GRAPH_PHENOMENOLOGICAL, scaled_rates)
from model.structs import Types  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "11"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "4"))
DOC = Path(__file__).resolve().parents[2] / "doc"

KIND_NAME = {KIND_A: "A", KIND_B: "B", KIND_F: "F"}


def spec_constant(name):
    """Value of a constant from its row in the interface specification."""
    lines = (DOC / "interface.rst").read_text().splitlines()
    for n, line in enumerate(lines):
        if line.strip() == f"* - ``{name}``":
            return int(lines[n + 1].strip().lstrip("- ").split()[0])
    raise KeyError(name)


PICK_LATENCY = spec_constant("PickLatency")

# Cycles from a window's dependency at the scheduler's input ports to the
# start of its pick. The specification leaves this qualify stage open and
# lets a pick pass over windows still in it only within PickLatency plus 8
# cycles of a latest dispatch cycle, so 8 cycles are allowed here.
QUALIFY = 8

# A pick takes 6 cycles, and a window behind another one in the pick order
# may have to wait for that window's pick first.
PICK_CYCLES = 6
ALLOWED = QUALIFY + PICK_CYCLES + PICK_LATENCY

# The scheduler samples the idle state of the engines and the state of the
# ports a cycle after the ports show it. A pick in flight then runs out
# before one that counts a newly idle engine or a newly free port starts,
# and that pick is dispatched within PickLatency. An engine or port counts
# as idle or free only once it has been so for this many cycles.
SETTLE = 1 + PICK_CYCLES + PICK_LATENCY

# dispatch cycles of two windows issued by consecutive picks: the second
# pick starts while the first window's issue runs
ISSUE_CYCLES = 2

# slab stream of a circuit-level window, in words
SLAB_WORDS = (D_MAX + 1) * ((D_MAX + 1) // 2)


# =============================================================================
# Scheduler and engine ports, cycle by cycle
# =============================================================================

@dataclass
class Launch:
    """One dispatch seen on the scheduler's port."""
    cycle: int
    engines: int
    graph: int
    win: int
    basis: int
    kind: int
    limit: int
    name: str = ""
    ready: int = None

    @property
    def copies(self):
        return bin(self.engines).count("1")


@dataclass
class PortLog:
    """Per-cycle samples of the scheduler's ports, and events of both the
    scheduler's and the engines' ports."""
    ports: dict = field(default_factory=dict)
    launches: list = field(default_factory=list)
    closes: list = field(default_factory=list)
    finals: list = field(default_factory=list)
    engine_launches: list = field(default_factory=list)
    slab_beats: dict = field(default_factory=dict)
    results: list = field(default_factory=list)


class PortWatch:
    """Samples the ports of sbq_scheduler and of every sbq_engine in the
    cycle numbering of the bench (the value an input holds in cycle k is the
    one its flop takes at edge k)."""

    def __init__(self, bench, dut):
        self.bench = bench
        self.dut = dut
        types = Types(bench.cfg)
        self.dispatch_t = types["dispatch_t"]
        self.evt_t = types["round_evt_t"]
        self.sched = dut.u_scheduler
        self.engines = [dut.g_engine[e].u_engine for e in range(ENGINES)]
        self.log = PortLog()
        self.task = None
        # graph of the window each engine holds, from its dispatch until it
        # is idle again
        self.held = [None] * ENGINES
        self.was_idle = [1] * ENGINES
        self.both_graphs = []

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()

    def cycle(self):
        now = int(get_sim_time(unit="ps"))
        return (now - self.bench.t_start) // CLOCK_PS

    async def _run(self):
        sched = self.sched
        engines = self.engines
        clk = self.dut.clk_i
        log = self.log
        while True:
            await FallingEdge(clk)
            await ReadOnly()
            k = self.cycle()
            try:
                req = int(sched.rd_req_valid_o.value)
                # a port is free for every window when neither its
                # defect stream nor its slab stream runs
                ready = int(sched.rd_req_ready_i.value) & \
                    ~int(sched.slab_busy_i.value) & 0b11
                valid = int(sched.dispatch_valid_o.value)
                idle = int(sched.idle_i.value)
                enabled = int(sched.eng_en_i.value) & \
                    ~int(sched.retired_i.value)
                evt = int(sched.evt_valid_i.value)
                final = int(sched.final_valid_i.value)
                slab = [int(eng.slab_valid_i.value) for eng in engines]
                taken = [int(eng.dispatch_valid_i.value) for eng in engines]
                result = [int(eng.result_valid_o.value) for eng in engines]
                eng_idle = [int(eng.idle_o.value) for eng in engines]
            except ValueError:
                continue
            log.ports[k] = (req, ready, idle & enabled)
            if evt:
                fields = self.evt_t.unpack(int(sched.evt_i.value),
                                           nested=False)
                log.closes.append((k, fields["kind"], fields["round"]))
            if final:
                log.finals.append((k, int(sched.final_win_i.value)))
            if valid:
                fields = self.dispatch_t.unpack(int(sched.dispatch_o.value),
                                                nested=False)
                log.launches.append(Launch(
                    k, valid, fields["graph"], fields["win"], fields["basis"],
                    fields["kind"], fields["limit"]))
            for e, eng in enumerate(engines):
                if taken[e]:
                    fields = self.dispatch_t.unpack(int(eng.dispatch_i.value),
                                                    nested=False)
                    log.engine_launches.append(
                        (k, e, fields["graph"], fields["basis"],
                         fields["kind"], fields["win"]))
                    self.held[e] = fields["graph"]
                elif eng_idle[e] and not self.was_idle[e]:
                    self.held[e] = None
                self.was_idle[e] = eng_idle[e]
                if slab[e]:
                    log.slab_beats.setdefault(e, []).append(k)
                if result[e]:
                    log.results.append((k, e))
            graphs = {g for g in self.held if g is not None}
            if len(graphs) == 2:
                self.both_graphs.append(k)

    # --------------------------------------------------------------- queries

    def launches_of(self, kind=None, basis=None, after=-1):
        return [la for la in self.log.launches if la.cycle > after
                and (kind is None or la.kind == kind)
                and (basis is None or la.basis == basis)]

    def close_of(self, round_index):
        """Cycle of the round event of a round at the scheduler's port."""
        for k, _, index in self.log.closes:
            if index == round_index:
                return k
        return None

    def port(self, k):
        """(request, port free, idle enabled engines) in cycle k."""
        return self.log.ports.get(k, (0, 0, 0))

    def idle_at(self, k):
        return bin(self.port(k)[2]).count("1")

    def first_idle(self, start, count=1, limit=20_000):
        for k in range(start, start + limit):
            if k in self.log.ports and self.idle_at(k) >= count:
                return k
        return None

    def settled(self, k):
        """(port free, idle enabled engines) that held in every cycle of
        the SETTLE cycles up to k."""
        free = 0b11
        idle = enabled_mask()
        for j in range(k - SETTLE, k + 1):
            _, port_free, port_idle = self.port(j)
            free &= port_free
            idle &= port_idle
        return free, idle

    def scrubbing(self, k):
        """Enabled engines that have delivered the result of their last
        dispatch before cycle k and are not idle in k, so still scrub."""
        idle = self.port(k)[2]
        engines = 0
        for e in range(ENGINES):
            if (idle >> e) & 1:
                continue
            taken = [j for j, n, *_ in self.log.engine_launches
                     if n == e and j < k]
            delivered = [j for j, n in self.log.results if n == e and j < k]
            if taken and delivered and delivered[-1] > taken[-1]:
                engines |= 1 << e
        return engines


# =============================================================================
# Windows and their ready cycles from the ports
# =============================================================================

def name_launches(watch, xcfg, first_round=0):
    """Names each first launch of a window as A_k, B_k or F of its basis, in
    the order of launch, and sets its ready cycle as the scheduler's ports
    show it: the round event that closes an A window, the later final
    result of the two A neighbours of a B window, and that of A_k with the
    closing event for F."""
    counts = {}
    last = {}
    named = []
    entry_of = {}
    finals = watch.log.finals
    for launch in watch.log.launches:
        # A table entry is used again once its window has its final result,
        # so a launch on an entry with no final result since its last
        # launch runs that window again.
        key = (launch.kind, launch.basis, launch.win)
        before = last.get(key)
        last[key] = launch
        if before is not None and not any(
                win == launch.win and before.cycle < k <= launch.cycle
                for k, win in finals):
            continue
        index = counts.get((launch.kind, launch.basis), 0)
        counts[(launch.kind, launch.basis)] = index + 1
        launch.name = f"{KIND_NAME[launch.kind]}_{index}{'XZ'[launch.basis]}"
        if launch.kind == KIND_A:
            entry_of[(launch.basis, index)] = launch
        named.append(launch)

    def final_after(launch):
        for k, win in watch.log.finals:
            if win == launch.win and k > launch.cycle:
                return k
        return None

    period = xcfg.period
    for launch in named:
        index = int(launch.name.split("_")[1][:-1])
        if launch.kind == KIND_A:
            last = period - 1 if index == 0 else \
                index * period + xcfg.c + xcfg.u - 1
            launch.ready = watch.close_of(first_round + last)
        else:
            lower = entry_of.get((launch.basis, index))
            upper = entry_of.get((launch.basis, index + 1))
            needs = [lower] + ([upper] if launch.kind == KIND_B else [])
            cycles = [final_after(a) for a in needs if a is not None]
            if launch.kind == KIND_F:
                cycles += [k for k, kind, _ in watch.log.closes if kind != 0
                           and k < launch.cycle][-1:]
            if None not in cycles and cycles:
                launch.ready = max(cycles)
    return named


def held_behind_other_port(watch, named, budget):
    """Cycles in which a ready window of one basis is not dispatched
    although its own port is free, the other basis's port is busy with a
    stream, and enough idle enabled engines are left over beyond the copies
    of the other basis's next window, when that one is ready too. A window
    is given QUALIFY, a pick ahead of it and PickLatency from its ready
    cycle first, and the port and engines SETTLE cycles.

    Enough is one engine, or two while an engine still scrubs and the
    window is patient. The specification lets a window whose latest
    dispatch cycle is at least WaitMargin ahead wait for scrubbing engines
    until the smaller of its share and two engines are idle. A window
    dispatched with the full BUDGET had its deadline at least BUDGET after
    the dispatch, far more than its need, SlabWait and WaitMargin, so it
    was patient throughout its wait. Returns (window, cycle) pairs."""
    held = []
    for launch in named:
        if launch.ready is None:
            continue
        own = launch.basis
        other = 1 - own
        patient = launch.limit == budget
        for k in range(launch.ready + ALLOWED, launch.cycle):
            _, free_now, idle_now = watch.port(k)
            free, idle = watch.settled(k)
            if not (free >> own) & 1 or (free_now >> other) & 1:
                continue
            ahead = [w for w in named if w.basis == other and
                     w.ready is not None and w.ready <= k <= w.cycle]
            copies = ahead[0].copies if ahead else 0
            left = bin(idle).count("1") - copies
            coming = bin(watch.scrubbing(k)).count("1")
            enough = 1
            if patient and bin(idle_now).count("1") - copies + coming >= 2:
                enough = 2
            if left >= enough:
                held.append((launch.name, k))
    return held


def report_launches(bench, named):
    for launch in named:
        bench.log.info(
            "%s: ready %s, dispatched %d on engines 0b%s, limit %d, %s",
            launch.name, launch.ready, launch.cycle,
            format(launch.engines, f"0{ENGINES}b"), launch.limit,
            "circuit" if launch.graph == GRAPH_CIRCUIT else
            "phenomenological")


class EveryWindow:
    """Stands for the names of every window in the scoreboard's list of
    windows that must not be released not decoded."""

    def __contains__(self, name):
        return True


def require_decoded(bench):
    """Fails on any section whose own flags, as received, say not
    decoded."""
    bench.sb.require_decoded = EveryWindow()


# =============================================================================
# Stimulus steps
# =============================================================================

def round_packets(exp, first, last, period, label, start=0):
    """Packets first .. last of an experiment, one per period from start
    (relative to the bench's send base)."""
    return [Packet(list(exp.packets[n]), at=start + (n - first) * period,
                   tag=exp.tag, label=f"{label} packet {n}")
            for n in range(first, last + 1)]


async def wait_for(bench, condition, what, limit=20_000, step=2):
    deadline = bench.cycle + limit
    while not condition():
        if bench.cycle > deadline:
            bench.fail(f"stimulus: {what} not seen within {limit} cycles")
        await bench.run_cycles(step)


def launch_named(watch, xcfg, name):
    for launch in name_launches(watch, xcfg):
        if launch.name == name:
            return launch
    return None


def result_after(watch, launch):
    """Cycle of the first result of a launch's engines after it."""
    cycles = [k for k, e in watch.log.results
              if k > launch.cycle and (launch.engines >> e) & 1]
    return min(cycles) if cycles else None


def layer_edges(basis, first, last, rate, rng):
    """Edges of one basis owned by layers first .. last, each fired at
    rate."""
    def forced(edge_basis, edge):
        return edge_basis == basis and first <= edge.owner[0] <= last and \
            rng.random() < rate
    return forced


def enabled_mask():
    return (1 << ENGINES) - 1


# =============================================================================
# 1. A window of the other basis beside a slab stream (design review C7)
# =============================================================================

# X noise per edge in the commit layers of A_1, so that A_1 X runs long
C7_RATE = 0.02


@cocotb.test()
async def test_stream_other_basis(dut):
    """Circuit mode at d = 11. A_1 X is heavy and every Z window empty, so
    B_0 Z has run and left its engines idle while A_1 X still runs. Those
    engines are disabled until B_0 X is dispatched in cycle s, on the two
    engines of A_1 X, and its slab stream holds the X port until s + 75.
    They are enabled again at once, and the closing round of A_2 is sent so
    that its event reaches the scheduler about s + 10. A_2 X and A_2 Z then
    share two idle engines, X first. Z, whose port is free, must be
    dispatched within PickLatency of its pick, which starts at the latest
    QUALIFY cycles and the pick of X after the close at the scheduler's
    port with two engines idle. Over the whole run no ready window waits while only the
    other basis's port is held, no window is released not decoded, and
    every record equals the model at exactly L."""
    bench = await new_bench(dut, "test_stream_other_basis", 21)
    require_decoded(bench)
    d = D_MAX
    slabs = (class_slab(),) * 2
    await load_slabs(bench, 0, slabs)
    await clear_sticky(bench)
    xcfg = circuit_cfg(d, 0)
    period = xcfg.period
    cexp = circuit_experiment(
        d, 3 * period, 0.0, bench.seed, BASIS_X,
        forced=layer_edges(BASIS_X, period, period + xcfg.c - 1, C7_RATE,
                           bench.rng))
    exp = cexp.exp
    cases = {case.name: case for case in offline(cexp, xcfg, slabs)}
    bench.log.info("model: A_1X %d steps (overflow %d), B_0X %d steps",
                   cases["A_1X"].result.steps, cases["A_1X"].result.overflow,
                   cases["B_0X"].result.steps)
    await program(bench, xcfg)
    watch = PortWatch(bench, dut).start()

    # A_0 alone, then every round up to the last one of A_2
    fast = 8
    start = bench.cycle + 8
    bench.send(round_packets(exp, 0, period - 1, fast, "A_0"), start)
    bench.send(round_packets(exp, period, 3 * period - 2, fast, "A_1"),
               start + 1500)
    await wait_for(bench, lambda: launch_named(watch, xcfg, "B_0Z"),
                   "launch of B_0 Z")
    b0z = launch_named(watch, xcfg, "B_0Z")
    a1x = launch_named(watch, xcfg, "A_1X")
    await wait_for(bench, lambda: result_after(watch, b0z) is not None and
                   (watch.port(bench.cycle)[2] & b0z.engines) == b0z.engines,
                   "B_0 Z delivered and its engines idle")
    if result_after(watch, a1x) is not None:
        bench.fail("stimulus: A_1 X delivered before B_0 Z, so B_0 X does "
                   "not meet the case")
    await bench.write("ENG_EN", a1x.engines)

    # B_0 X on the engines of A_1 X, then the other two back and A_2 closed
    # ten cycles after the dispatch of B_0 X
    await wait_for(bench, lambda: launch_named(watch, xcfg, "B_0X"),
                   "launch of B_0 X", step=1)
    b0x = launch_named(watch, xcfg, "B_0X")
    bench.apb_submit(sbq_env.REG["ENG_EN"], True, enabled_mask())
    beats = len(exp.packets[3 * period - 1])
    bench.send(round_packets(exp, 3 * period - 1, 3 * period, 200, "A_2"),
               b0x.cycle + 10 - (beats - 1))
    await bench.drain()
    watch.stop()

    # the case
    named = name_launches(watch, xcfg)
    report_launches(bench, named)
    a2x = launch_named(watch, xcfg, "A_2X")
    a2z = launch_named(watch, xcfg, "A_2Z")
    held_until = b0x.cycle + SLAB_WORDS + 3
    t_close = [e.close.t_close for e in bench.events if e.kind == "epoch"][2]
    close = a2z.ready
    pick = watch.first_idle(close, 2) if close is not None else None
    bench.log.info("B_0X dispatched in %d on 0b%s, X port held to %d; A_2 "
                   "closed in %d, at the scheduler in %s, two engines idle "
                   "from %s; A_2X dispatched in %d, A_2Z in %d", b0x.cycle,
                   format(b0x.engines, "b"), held_until, t_close, close,
                   pick, a2x.cycle, a2z.cycle)
    if b0x.engines & ~a1x.engines or b0x.graph != GRAPH_CIRCUIT:
        bench.fail("stimulus: B_0 X not on the engines of A_1 X in circuit "
                   "mode")
    if pick is None or pick + ALLOWED >= held_until:
        bench.fail(f"stimulus: A_2 closed at the scheduler in {close} with "
                   f"two engines idle from {pick}, too late for the X port "
                   f"held until {held_until}")
    problems = []
    late = a2z.cycle - pick
    if late > ALLOWED:
        problems.append(
            f"A_2 Z dispatched in cycle {a2z.cycle}, {late} cycles after the "
            f"close at the scheduler with two engines idle (cycle {pick}), "
            f"where QUALIFY, a pick ahead and PickLatency allow {ALLOWED}; "
            f"B_0 X holds the X port from {b0x.cycle} to {held_until} and "
            f"A_2 X is dispatched in {a2x.cycle}")
    held = held_behind_other_port(watch, named, xcfg.budget)
    if held:
        problems.append(f"{len(held)} cycles in which a ready window waits "
                        f"behind the other basis's port, first {held[:3]}, "
                        f"last {held[-1]}")
    if problems:
        bench.fail("; ".join(problems))
    experiments_decoded(bench, 1)
    await bench.check_counters(exact_drop=0)
    bench.sync()


# =============================================================================
# 2. A windows of both bases dispatched together (design review C1)
# =============================================================================

def streams_of(watch, launch):
    """Slab beat cycles of every copy of a launch, by engine."""
    return {e: [k for k in watch.log.slab_beats.get(e, [])
                if launch.cycle < k <= launch.cycle + SLAB_WORDS + 2]
            for e in range(ENGINES) if (launch.engines >> e) & 1}


@cocotb.test()
async def test_both_bases_side_by_side(dut):
    """Circuit mode at d = 11 with dense noise in both bases, so that A_0 X
    and A_0 Z close on one beat and both overflow. One window is issued
    per pick, and the pick of Z starts while the issue of X runs, so on
    the engines' dispatch ports every copy of a window is taken in one
    cycle t, Z within a pick and an issue of X. Each copy receives its
    basis's slab words in cycles t + 3 to t + 74 without a gap, and Z is
    dispatched while the X stream runs, so the two streams run side by
    side and neither waits for the other's port. Every record, overflow
    sections included, equals the model at exactly L, and no engine
    reaches its cycle backstop."""
    bench = await new_bench(dut, "test_both_bases_side_by_side", 22)
    require_decoded(bench)
    d = D_MAX
    slabs = (random_slab(bench.rng, 1, 3), random_slab(bench.rng, 1, 3))
    await load_slabs(bench, 0, slabs)
    await clear_sticky(bench)
    xcfg = circuit_cfg(d, 0)
    period = xcfg.period
    chosen = None
    for attempt in range(6):
        cexp = circuit_experiment(d, period + 2, DENSE_RATE,
                                  bench.seed + 100 * attempt)
        cases = {c.name: c for c in offline(cexp, xcfg, slabs)}
        if cases["A_0X"].result.overflow and cases["A_0Z"].result.overflow:
            chosen = cexp
            break
    if chosen is None:
        bench.fail("stimulus: no seed gave A_0 overflowing in both bases")
    await program(bench, xcfg)
    watch = PortWatch(bench, dut).start()
    bench.send(round_packets(chosen.exp, 0, period + 2, 8, "dense"))
    await bench.drain()
    watch.stop()

    named = name_launches(watch, xcfg)
    report_launches(bench, named)
    launches = {la.name: la for la in named}
    problems = []
    taken = {}
    for name in ("A_0X", "A_0Z"):
        launch = launches[name]
        cycles = {k for k, e, *_ in watch.log.engine_launches
                  if (launch.engines >> e) & 1 and k == launch.cycle}
        taken[name] = launch.cycle
        if len(cycles) != 1:
            problems.append(f"{name}: copies taken on the engines in cycles "
                            f"{sorted(cycles)}")
        for e, beats in streams_of(watch, launch).items():
            want = list(range(launch.cycle + 3,
                              launch.cycle + SLAB_WORDS + 3))
            if beats != want:
                problems.append(
                    f"{name}: engine {e} slab beats {beats[:2]}..{beats[-2:]} "
                    f"({len(beats)}), expected cycles {want[0]} to "
                    f"{want[-1]}")
    bench.log.info("A_0 dispatched on the engines' ports: %s", taken)
    if launches["A_0X"].ready != launches["A_0Z"].ready:
        bench.fail(f"stimulus: A_0 X closed at the scheduler in "
                   f"{launches['A_0X'].ready} and A_0 Z in "
                   f"{launches['A_0Z'].ready}, not on one beat")
    first, second = sorted(taken.values())
    if second - first > PICK_CYCLES + ISSUE_CYCLES:
        problems.append(f"A_0 X dispatched in cycle {taken['A_0X']} and A_0 "
                        f"Z in {taken['A_0Z']}, more than a pick and an "
                        f"issue apart, though both closed at the scheduler "
                        f"in {launches['A_0X'].ready} with "
                        f"{watch.idle_at(launches['A_0X'].ready)} engines "
                        "idle")
    if second > first + SLAB_WORDS + 2:
        problems.append(f"the second A_0 window was dispatched in cycle "
                        f"{second}, after the first one's slab stream "
                        f"ended in {first + SLAB_WORDS + 2}")
    if problems:
        bench.fail("; ".join(problems))
    experiments_decoded(bench, 1)
    expect(bench, "overflow sections", bench.sb.tally["overflow"] >= 2, True)
    status = await bench.read("STATUS")
    expect(bench, "STATUS.backstop", (status >> STATUS_BIT["backstop"]) & 1,
           0)
    await bench.check_counters(exact_drop=0)
    bench.sync()


# =============================================================================
# 3. Dense circuit-level experiment on every engine
# =============================================================================

# per-edge rate of the dense experiment, at which most windows overflow
POOL_RATE = 0.006


@cocotb.test()
async def test_dense_circuit_pool(dut):
    """A dense circuit-level experiment at d = 11 and the real round period
    on four engines, two epochs and the final one. No section is released
    not decoded, by its own flags as received, no ready window waits behind
    the other basis's port, and every record equals the model at exactly
    L with no backstop, mismatch or retirement."""
    bench = await new_bench(dut, "test_dense_circuit_pool", 23)
    require_decoded(bench)
    bench.sb.full_limit = True
    d = D_MAX
    slabs = (random_slab(bench.rng, 1, 3), random_slab(bench.rng, 1, 3))
    await load_slabs(bench, 1, slabs)
    await clear_sticky(bench)
    xcfg = circuit_cfg(d, 1)
    cexp = circuit_experiment(d, 2 * xcfg.period + 3, POOL_RATE, bench.seed)
    overflow = [c.name for c in offline(cexp, xcfg, slabs)
                if c.result.overflow]
    bench.log.info("model overflow windows at BUDGET: %s", overflow)
    await program(bench, xcfg)
    watch = PortWatch(bench, dut).start()
    period = scaled_rates(d)[0]
    bench.send(round_packets(cexp.exp, 0, len(cexp.exp.packets) - 1, period,
                             "dense", start=0))
    await bench.drain()
    watch.stop()
    named = name_launches(watch, xcfg)
    report_launches(bench, named)
    held = held_behind_other_port(watch, named, xcfg.budget)
    if held:
        bench.fail(f"{len(held)} cycles in which a ready window waits behind "
                   f"the other basis's port, first {held[:3]}")
    experiments_decoded(bench, 1)
    await bench.check_counters(exact_drop=0)
    retired = await bench.read("ENG_RETIRED")
    expect(bench, "ENG_RETIRED", retired, 0)
    bench.sync()


# =============================================================================
# 4. Windows of both graphs in flight
# =============================================================================

# per-edge and per-qubit rates of the experiments whose last windows are
# still running when the next experiment dispatches
BUSY_RATE = {"phenomenological": 0.02, "circuit": 0.015}


def mode_experiment(bench, xcfg, rounds, seed):
    if xcfg.graph == GRAPH_CIRCUIT:
        return circuit_experiment(xcfg.d, rounds, BUSY_RATE["circuit"],
                                  seed).exp
    return sbq_env.generate(xcfg.d, rounds, BUSY_RATE["phenomenological"],
                            seed=seed)


@cocotb.test()
async def test_both_graphs_in_flight(dut):
    """Three experiments back to back at d = D_MAX: phenomenological,
    circuit-level and phenomenological, each closed right after the close
    of A_1. Each next round 0 follows the closing packet at once, with its
    rounds eight cycles apart, so its A_0 windows are dispatched while the
    A_1 and F windows of the experiment before still run. On the engines'
    ports a window of the other graph is held by an engine in the cycle of
    the first dispatch of each new experiment, and every record equals the
    model of its own mode at exactly L."""
    bench = await new_bench(dut, "test_both_graphs_in_flight", 24)
    require_decoded(bench)
    d = D_MAX
    slabs = (random_slab(bench.rng), random_slab(bench.rng))
    await load_slabs(bench, 0, slabs)
    await clear_sticky(bench)
    graphs = (GRAPH_PHENOMENOLOGICAL, GRAPH_CIRCUIT, GRAPH_PHENOMENOLOGICAL)
    watch = PortWatch(bench, dut).start()
    previous = None
    for n, graph in enumerate(graphs):
        xcfg = sbq_env.scaled_cfg(d, graph=graph, weight_bank=0)
        exp = mode_experiment(bench, xcfg, 2 * xcfg.period, bench.seed + n)
        if previous is not None:
            while len(previous[0].accepted) < len(previous[0].beats):
                await bench.run_cycles(8)
        await program(bench, xcfg)
        start = bench.cycle + 4 if previous is None else \
            max(bench.cycle + 4, previous[-1].at + 4)
        sent = round_packets(exp, 0, len(exp.packets) - 1, 8, f"exp{n}")
        bench.send(sent, start)
        previous = sent
    await bench.drain()
    watch.stop()

    # engines holding the other graph at each experiment's first dispatch
    problems = []
    for n in (1, 2):
        begin = bench.stream.runs[n].start_cycle
        first = [(k, e, g) for k, e, g, _, kind, _ in
                 watch.log.engine_launches
                 if k >= begin and g == graphs[n] and kind == KIND_A]
        if not first:
            problems.append(f"exp{n}: no dispatch seen")
            continue
        k = first[0][0]
        overlap = [c for c in watch.both_graphs if c >= k]
        bench.log.info("exp%d: first %s dispatch in cycle %d, both graphs "
                       "held from %s", n, "circuit" if graphs[n] else
                       "phenomenological", k, overlap[:1])
        if not overlap or overlap[0] != k:
            problems.append(f"exp{n}: no window of the other graph held "
                            f"by an engine when its first window was "
                            f"dispatched in cycle {k}")
    if problems:
        bench.fail("; ".join(problems))
    experiments_decoded(bench, len(graphs))
    modes = [run.xcfg.graph for run in bench.stream.runs]
    expect(bench, "graph latched per experiment", modes, list(graphs))
    await bench.check_counters(exact_drop=0)
    bench.sync()


# =============================================================================
# 5. Phenomenological windows behind a circuit-level slab stream
# =============================================================================

TAIL = spec_constant("Tail")

# lead experiment: round 0 and its closing packet at d = D_MAX, so that its
# two F windows are ready at the close
LEAD_BUDGET = 400
LEAD_RATE = {GRAPH_PHENOMENOLOGICAL: 0.002, GRAPH_CIRCUIT: 0.001}

# target experiment: d = 3, C = U = 1, rounds 0 and 1 and the closing
# packet, so that its A_0 windows close on round 1
TARGET_D = 3
TARGET_RATE = 0.02

# Engines of the lead's F windows, one each. The other two are enabled once
# both are dispatched and are left to the target experiment.
LEAD_ENGINES = 0b0011

# cycles from the dispatch of the lead's F Z to the target's round 1, which
# puts its close at the scheduler about 36 cycles after the dispatch of
# F X, with the two engines idle for SETTLE cycles by then
TARGET_GAP = 20

# Room of the target A_0 X from its T_close to its latest dispatch cycle
# (BUDGET above its dispatch need, with L = 2 * BUDGET + Tail). The first
# three put its latest dispatch cycle before the end of the X port's hold or
# less than PickLatency after it, the others after it.
HOLD_ROOMS = (36, 44, 52, 64, 140)


def target_cfg(room, need):
    budget = need + room
    return sbq_env.scaled_cfg(TARGET_D, c=1, u=1, budget=budget,
                              latency=2 * budget + TAIL,
                              graph=GRAPH_PHENOMENOLOGICAL)


def window_need(exp, xcfg, name):
    """Dispatch need of one window of an experiment, from the model."""
    cases = offline(SimpleNamespace(exp=exp), xcfg, ())
    return {case.name: case for case in cases}[name].threshold


@dataclass
class HoldRun:
    """One lead and target pair of the hold sweep."""
    lead_graph: int
    room: int
    budget: int = None
    latency: int = None
    lead: int = None
    target: int = None
    fx: Launch = None
    fz: Launch = None
    hold_end: int = None
    ready: int = None
    t_close: int = None
    latest: dict = field(default_factory=dict)
    taken: int = None
    copies: int = 0
    limit: int = None
    not_decoded: list = field(default_factory=list)

    @property
    def behind(self):
        return self.lead_graph == GRAPH_CIRCUIT

    @property
    def name(self):
        return f"{'behind' if self.behind else 'alone'} room {self.room}"

    def margin(self, window="A_0X"):
        return self.latest[window] - self.ready

    def describe(self):
        return (f"{self.name} (BUDGET {self.budget}, L {self.latency}): F X "
                f"of the lead dispatched {self.fx.cycle}, X port free from "
                f"{self.hold_end}, target ready {self.ready} (T_close "
                f"{self.t_close}), latest {self.latest['A_0X']} (margin "
                f"{self.margin()}), dispatched {self.taken} on "
                f"{self.copies} engines with limit {self.limit}, not decoded "
                f"{self.not_decoded or 'none'}")


async def hold_pair(bench, watch, lead_graph, room, seed):
    """A lead experiment of lead_graph at d = D_MAX, round 0 and closing,
    then the phenomenological target at d = 3, whose round 1 closes its A_0
    windows while the lead's F X loads."""
    run = HoldRun(lead_graph, room)
    lead_cfg = sbq_env.scaled_cfg(D_MAX, graph=lead_graph, weight_bank=0,
                                  budget=LEAD_BUDGET,
                                  latency=2 * LEAD_BUDGET + TAIL)
    if lead_graph == GRAPH_CIRCUIT:
        lead = circuit_experiment(D_MAX, 1, LEAD_RATE[lead_graph], seed).exp
    else:
        lead = sbq_env.generate(D_MAX, 1, LEAD_RATE[lead_graph], seed=seed)
    target = sbq_env.generate(TARGET_D, 2, TARGET_RATE, seed=seed + 1)
    need = window_need(target, target_cfg(room, LEAD_BUDGET), "A_0X")
    tcfg = target_cfg(room, need)
    run.budget = tcfg.budget
    run.latency = tcfg.latency

    # lead on two engines
    await bench.write("ENG_EN", LEAD_ENGINES)
    await program(bench, lead_cfg)
    begin = bench.cycle
    run.lead = len(bench.stream.runs)
    run.target = run.lead + 1
    sent = round_packets(lead, 0, len(lead.packets) - 1, 8, "lead")
    bench.send(sent)
    while len(sent[-1].accepted) < len(sent[-1].beats):
        await bench.run_cycles(4)

    # target round 0, then round 1 once both F windows are dispatched
    await program(bench, tcfg)
    opening = round_packets(target, 0, 0, 8, "target")
    bench.send(opening)
    await wait_for(bench, lambda: watch.launches_of(KIND_F, BASIS_Z, begin),
                   "dispatch of the lead's F Z", step=1)
    run.fz = watch.launches_of(KIND_F, BASIS_Z, begin)[0]
    run.fx = watch.launches_of(KIND_F, BASIS_X, begin)[0]
    bench.apb_submit(sbq_env.REG["ENG_EN"], True, enabled_mask())
    closing = round_packets(target, 1, len(target.packets) - 1, 8, "target")
    bench.send(closing, max(run.fz.cycle + TARGET_GAP,
                            opening[-1].at + len(opening[-1].beats) + 1))
    await bench.drain()

    # the target at the scheduler's and the engines' ports
    launches = [la for la in watch.launches_of(KIND_A, BASIS_X, run.fz.cycle)
                if la.graph == GRAPH_PHENOMENOLOGICAL]
    taken = [k for k, _, graph, basis, kind, _ in watch.log.engine_launches
             if k > run.fz.cycle and graph == GRAPH_PHENOMENOLOGICAL and
             basis == BASIS_X and kind == KIND_A]
    if launches and taken:
        run.taken = taken[0]
        run.copies = launches[0].copies
        run.limit = launches[0].limit
    run.ready = next(k for k, kind, index in watch.log.closes
                     if k > run.fz.cycle and kind == 0 and index == 1)
    span = range(run.fx.cycle + 1, run.fx.cycle + 4 * SLAB_WORDS)
    busy = next(k for k in span if not watch.port(k)[1] & 1)
    run.hold_end = next(k for k in span if k > busy and
                        watch.port(k)[1] & 1)

    # windows released not decoded, and the latest dispatch cycles of the
    # target's A windows from the specification's deadline and need
    for ec, _, pred in bench.sb.checked:
        if ec.run.number not in (run.lead, run.target):
            continue
        run.not_decoded += [case.name if ec.run.number == run.target else
                            f"lead {case.name}" for case in pred.windows
                            if case.not_decoded]
        if ec.run.number == run.target and ec.epoch == 0:
            run.t_close = ec.t_close
            deadline = ec.t_close + tcfg.latency - TAIL - tcfg.budget
            run.latest = {case.name: deadline - case.threshold
                          for case in pred.windows}
    bench.log.info("hold sweep: %s", run.describe())
    for la in watch.launches_of(after=run.fx.cycle - 1):
        if la.cycle < run.latest["A_0X"] + 2 * SLAB_WORDS:
            bench.log.info("  %s %s_0%s dispatched %d on 0b%s, limit %d",
                           "circuit" if la.graph == GRAPH_CIRCUIT else
                           "phenomenological", KIND_NAME[la.kind],
                           "XZ"[la.basis], la.cycle,
                           format(la.engines, f"0{ENGINES}b"), la.limit)
    return run


def hold_problems(watch, run):
    """Stimulus faults and failures of one pair."""
    stimulus = []
    problems = []
    if run.fx.graph != run.lead_graph or run.fz.graph != run.lead_graph:
        stimulus.append(f"{run.name}: the lead's F windows not of its graph")
    if run.fx.copies != 1 or run.fz.copies != 1:
        stimulus.append(f"{run.name}: the lead's F windows on engines "
                        f"0b{run.fx.engines:b} and 0b{run.fz.engines:b}")
    if bin(watch.settled(run.ready)[1]).count("1") < 2:
        stimulus.append(f"{run.name}: fewer than two engines idle in the "
                        f"{SETTLE} cycles up to the target's close at the "
                        f"scheduler ({run.ready})")
    if run.behind and not run.fx.cycle < run.ready < run.hold_end - ALLOWED:
        stimulus.append(f"{run.name}: target ready in {run.ready}, not "
                        f"{ALLOWED} cycles or more before the end of the X "
                        f"port's hold from {run.fx.cycle} to {run.hold_end}")

    # Every window is decoded where the dispatch rule leaves it room. A_0 Z
    # is picked after A_0 X, and behind the Z hold it finds both engines
    # taken by A_0 X when that one was picked alone. The copy it withdraws
    # then scrubs before it is idle, which WaitMargin covers and
    # PickLatency does not, so A_0 Z is left out in that case.
    room = {"A_0X": ALLOWED, "A_0Z": ALLOWED + PICK_CYCLES + ISSUE_CYCLES}
    lost = []
    for window in run.not_decoded:
        if window == "A_0Z" and run.behind and run.copies >= 2:
            continue
        if window not in room or run.margin(window) >= room[window]:
            lost.append(window if window not in room else
                        f"{window} (margin {run.margin(window)})")
    if lost:
        held = f"a slab stream holding the X port to {run.hold_end}" \
            if run.behind else "no slab stream"
        problems.append(f"{run.name}: released not decoded {lost}, behind "
                        f"{held}, the target ready at the scheduler in "
                        f"{run.ready} with its latest dispatch cycle in "
                        f"{run.latest['A_0X']}")

    # PickLatency from the close, or from the end of the hold
    if run.taken is not None:
        start = max(run.ready, run.hold_end) if run.behind else run.ready
        allowed = SETTLE if run.behind else ALLOWED
        if run.taken - start > allowed:
            problems.append(f"{run.name}: target taken by the engines in "
                            f"{run.taken}, {run.taken - start} cycles after "
                            f"{start}, where {allowed} are allowed")
    return stimulus, problems


@cocotb.test()
async def test_phen_behind_slab_hold(dut):
    """Two experiments in flight at d = D_MAX and d = 3. The lead is one
    round and its closing packet, so its F windows of both bases are ready
    at the close and run on one engine each, and the other two engines are
    enabled once both are dispatched. The phenomenological target follows
    with C = U = 1 and L = 2 * BUDGET + Tail, and its round 1 closes A_0
    while the lead's F X loads. BUDGET sets the room from the target's
    T_close to its latest dispatch cycle. Each room runs behind a
    phenomenological lead, which starts no stream, and behind a
    circuit-level one, whose slab stream holds the X port for up to VPL + 8
    cycles. The target A_0 X must be decoded wherever its margin from its
    close at the scheduler to its latest dispatch cycle is at least
    QUALIFY, a pick and PickLatency, so that a slab stream never costs it
    its dispatch. It is taken by the engines within that allowance of its
    close, or within SETTLE cycles of the end of the hold. Every other
    window is decoded as well, except A_0 Z in the case given in
    hold_problems, and every record equals the model at exactly L."""
    bench = await new_bench(dut, "test_phen_behind_slab_hold", 25)
    bench.sb.allow_not_decoded = True
    slabs = (random_slab(bench.rng), random_slab(bench.rng))
    await load_slabs(bench, 0, slabs)
    await clear_sticky(bench)
    watch = PortWatch(bench, dut).start()
    runs = []
    for n, room in enumerate(HOLD_ROOMS):
        for graph in (GRAPH_PHENOMENOLOGICAL, GRAPH_CIRCUIT):
            runs.append(await hold_pair(bench, watch, graph, room,
                                        bench.seed + 10 * n))
    watch.stop()

    stimulus = []
    problems = []
    for run in runs:
        found = hold_problems(watch, run)
        stimulus += found[0]
        problems += found[1]
    if stimulus:
        bench.fail("stimulus: " + "; ".join(stimulus))
    if problems:
        bench.fail("; ".join(problems))
    experiments_decoded(bench, 2 * len(runs))
    await bench.check_counters(exact_drop=0)
    bench.sync()


# =============================================================================
# Builds
# =============================================================================

# Tests that fail on the current RTL, with their known issues
KNOWN_ISSUES = {}

BUILDS = TopBuilds("test_top_dispatch", {
    "dmax5": (5, 4, ["test_both_graphs_in_flight"]),
    "default": (11, 4, ["test_stream_other_basis",
                        "test_both_bases_side_by_side",
                        "test_dense_circuit_pool",
                        "test_both_graphs_in_flight",
                        "test_phen_behind_slab_hold"]),
}, known=KNOWN_ISSUES)

globals().update(BUILDS.pytest_functions())
