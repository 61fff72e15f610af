# =============================================================================
# test_top_sweep.py : engine-count and D_MAX sweeps, retirement in flight
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, RisingEdge, ValueChange
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_runner  # noqa: E402
from sbq_env import (  # noqa: E402
    CLOCK_PS, COUNTERS, STATUS_BIT, Bench, base_seed, generate,
    run_experiments, scaled_cfg)
from model.constants import ABORT_CYCLES  # noqa: E402
from model.experiment import XCfg  # noqa: E402
from model.record import (  # noqa: E402
    FLAG_DUPLICATED, FLAG_NOT_DECODED, FLAG_VOTED)
from test_top import StuckTolerance  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "11"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "4"))
HERE = Path(__file__).name


class SweepBench(Bench):
    """The common bench, with a rerun line that names this file."""

    def fail(self, message):
        build = os.environ.get("SBQ_BUILD", "sweep")
        text = (f"[{self.name} seed {self.seed} cycle {self.cycle}] "
                f"{message}\n  rerun: SBQ_SEED={self.seed // 1000} "
                f"SBQ_TESTCASE={self.name} python3 -m pytest -q "
                f"dv/tests/{HERE}::test_top_{build}")
        self.log.error(text)
        self.errors.append(text)
        for _, event in self.waiters:
            event.set()
        raise AssertionError(text)


async def new_bench(dut, name, salt):
    seed = base_seed(1) * 1000 + salt
    bench = await SweepBench.create(dut, seed, name)
    bench.log.info("%s: seed %d, D_MAX %d, %d engines", name, seed, D_MAX,
                   ENGINES)
    return bench


async def clear_sticky(bench, irq=()):
    await bench.write("STATUS", (1 << len(STATUS_BIT)) - 1)
    await bench.write("CNT_CLEAR", (1 << len(COUNTERS)) - 1)
    await bench.write("IRQ_EN", sum(1 << STATUS_BIT[n] for n in irq))


# =============================================================================
# Engine handshake monitor and result faults
# =============================================================================

class EnginePorts:
    """Watches dispatch_valid_i and result_valid_o of every engine and can
    corrupt or hold an engine's result.

    A corrupted result has one data-mask bit forced to 1 (bit 0, as in
    test_top.py). A held result is hidden from its consumers when the engine
    presents it, with idle_o held low so that the engine looks busy, and is
    presented unchanged when the test lets it go. This makes a copy finish
    later than its partners, which identical engines never do on their own.
    """

    def __init__(self, bench, dut, engines, stuck_bit):
        self.bench = bench
        self.dut = dut
        self.engines = [dut.g_engine[e].u_engine for e in range(engines)]
        self.stuck_bit = stuck_bit
        self.dispatches = [[] for _ in range(engines)]
        self.results = [[] for _ in range(engines)]
        self.natural = [[] for _ in range(engines)]
        self.groups = {}
        self.corrupt = lambda engine, cycle: False
        self.hold = lambda engine, cycle: False
        self.forcing = [False] * engines
        self.held = {}
        self.tasks = []

    def cycle(self):
        now = int(get_sim_time(unit="ps"))
        return (now - self.bench.t_start) // CLOCK_PS + 1

    def start(self):
        for e in range(len(self.engines)):
            self.tasks.append(cocotb.start_soon(self._dispatch(e)))
            self.tasks.append(cocotb.start_soon(self._result(e)))

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def group_of(self, engine, cycle):
        """Engines dispatched in the last dispatch of `engine` at or before
        `cycle`, and that dispatch cycle."""
        before = [k for k in self.dispatches[engine] if k <= cycle]
        if not before:
            return None, 0
        return before[-1], self.groups[before[-1]]

    def last_dispatch(self, engine):
        return self.dispatches[engine][-1] if self.dispatches[engine] \
            else None

    async def _dispatch(self, e):
        valid = self.engines[e].dispatch_valid_i
        while True:
            await ValueChange(valid)
            if int(valid.value):
                k = self.cycle()
                self.dispatches[e].append(k)
                self.groups[k] = self.groups.get(k, 0) | (1 << e)

    async def _result(self, e):
        eng = self.engines[e]
        valid = eng.result_valid_o
        result = eng.result_o
        while True:
            await ValueChange(valid)
            if self.forcing[e] or not int(valid.value):
                continue
            k = self.cycle()
            self.natural[e].append(k)
            value = int(result.value)
            stuck = self.corrupt(e, k)
            if stuck:
                value |= 1 << self.stuck_bit
            if self.hold(e, k):
                self.forcing[e] = True
                valid.value = Force(0)
                eng.idle_o.value = Force(0)
                self.held[e] = (k, value)
                self.bench.log.info("engine %d result of cycle %d held%s", e,
                                    k, " and corrupted" if stuck else "")
                continue
            self.results[e].append(k)
            if stuck:
                result.value = Force(value)
                self.bench.log.info("engine %d result of cycle %d "
                                    "corrupted", e, k)
                await ValueChange(valid)
                result.value = Release()

    async def let_go(self, e, scrub=48):
        """Presents a held result for one cycle, then keeps idle_o low for
        `scrub` cycles as after a normal result."""
        eng = self.engines[e]
        _, value = self.held.pop(e)
        await FallingEdge(self.dut.clk_i)
        eng.result_o.value = Force(value)
        eng.result_valid_o.value = Force(1)
        self.results[e].append(self.cycle())
        await FallingEdge(self.dut.clk_i)
        eng.result_valid_o.value = Force(0)
        for _ in range(scrub):
            await FallingEdge(self.dut.clk_i)
        eng.result_o.value = Release()
        eng.result_valid_o.value = Release()
        eng.idle_o.value = Release()
        await FallingEdge(self.dut.clk_i)
        self.forcing[e] = False


def stuck_bit_of(bench):
    # data-mask bit 0 of result_o, after the two crossing masks
    return 2 * bench.cfg.VPL


async def watch_irq(bench, dut, seen):
    await RisingEdge(dut.irq_o)
    now = int(get_sim_time(unit="ps"))
    seen["cycle"] = (now - bench.t_start) // CLOCK_PS + 1


# =============================================================================
# Copy flags against the pool
# =============================================================================

def check_copy_flags(bench, retired_at, pool_after, strict=False):
    """Section flags as the pool allows: no copy flag with not decoded, and
    after a retirement no more copies than engines are left. With `strict`
    a voted section must also be flagged duplicated, because a window run
    on three copies is flagged both. Returns the duplicated and voted
    section counts."""
    dup = voted = 0
    for ec, rec, _ in bench.sb.checked:
        for n, sec in enumerate(rec.sections):
            name = f"{ec.name} section {n} flags {sec.flags:06b}"
            is_dup = bool(sec.flags & FLAG_DUPLICATED)
            is_voted = bool(sec.flags & FLAG_VOTED)
            dup += is_dup
            voted += is_voted
            if strict and is_voted and not is_dup:
                bench.fail(f"{name}: voted but not duplicated")
            if (is_dup or is_voted) and sec.flags & FLAG_NOT_DECODED:
                bench.fail(f"{name}: not decoded but run on copies")
            if retired_at is None or ec.t_close <= retired_at:
                continue
            if is_voted and pool_after < 3:
                bench.fail(f"{name}: voted with {pool_after} engines left")
            if is_dup and pool_after < 2:
                bench.fail(f"{name}: duplicated with {pool_after} engine "
                           "left")
    return dup, voted


# =============================================================================
# Engine-count sweep
# =============================================================================

async def engine_sweep(dut, name, strict):
    bench = await new_bench(dut, name, 21)
    d = 5 if D_MAX >= 5 else 3
    xcfg = scaled_cfg(d)
    exp = generate(d, 5 * xcfg.period + 3, 0.005, seed=bench.seed)
    await bench.configure(xcfg)
    await clear_sticky(bench, irq=("retired",))
    ports = EnginePorts(bench, dut, ENGINES, stuck_bit_of(bench))
    ports.start()
    seen = {}
    irq = cocotb.start_soon(watch_irq(bench, dut, seen))
    bench.send_experiment(exp, xcfg)

    # victim retired while it runs a copy, after two epochs
    victim = ENGINES // 2
    while sum(e.kind == "epoch" for e in bench.events) < 2:
        await bench.run_cycles(32)
    mark = len(ports.dispatches[victim])
    limit = bench.cycle + 4 * xcfg.period * 240
    while len(ports.dispatches[victim]) == mark:
        if bench.cycle > limit:
            bench.fail(f"stimulus: engine {victim} got no dispatch after "
                       "epoch 1")
        await bench.run_cycles(2)
    launched = ports.dispatches[victim][-1]
    await bench.wait_cycle(launched + 8)
    running = not any(k > launched for k in ports.results[victim])
    op = await bench.write("ENG_RETIRE", 1 << victim)
    retired_at = op.done_cycle
    bench.log.info("engine %d dispatched in cycle %d, retired in cycle %d "
                   "%s", victim, launched, retired_at,
                   "while running" if running else "after its result")
    if not running:
        bench.fail(f"stimulus: engine {victim} finished its copy before "
                   "the retirement")
    await bench.drain()
    irq.cancel()
    ports.stop()

    late = [k for k in ports.dispatches[victim] if k > retired_at + 2]
    if late:
        bench.fail(f"retired engine {victim} dispatched in cycles {late}")
    after = [k for k in ports.results[victim] if k > launched]
    if not after or after[0] > retired_at + ABORT_CYCLES + 4:
        bench.fail(f"engine {victim} delivered no aborted result within "
                   f"{ABORT_CYCLES} cycles of its retirement in cycle "
                   f"{retired_at}: results after its dispatch {after}")
    retired = await bench.read("ENG_RETIRED")
    if retired != 1 << victim:
        bench.fail(f"ENG_RETIRED 0x{retired:x}, expected engine {victim}")
    status = await bench.read("STATUS")
    if not (status >> STATUS_BIT["retired"]) & 1:
        bench.fail("STATUS.retired clear after a retirement")
    if "cycle" not in seen:
        bench.fail("irq_o did not rise for the retirement")
    got = await bench.check_counters()
    dup, voted = check_copy_flags(bench, retired_at, ENGINES - 1, strict)
    windows = got["CNT_WINDOWS"]
    bench.log.info("windows %d, duplicated %d (flags %d), voted %d (flags "
                   "%d), dispatches per engine %s", windows,
                   got["CNT_DUPLICATED"], dup, got["CNT_VOTED"], voted,
                   [len(x) for x in ports.dispatches])
    if strict and got["CNT_VOTED"] > got["CNT_DUPLICATED"]:
        bench.fail(f"CNT_VOTED {got['CNT_VOTED']} above CNT_DUPLICATED "
                   f"{got['CNT_DUPLICATED']}, which counts every window "
                   "run on two or more copies")
    if got["CNT_DUPLICATED"] + got["CNT_VOTED"] == 0:
        bench.fail(f"no window of {windows} ran on copies with "
                   f"{ENGINES} engines")
    if ENGINES >= 5 and got["CNT_VOTED"] == 0:
        bench.fail(f"no window of {windows} ran on three copies with "
                   f"{ENGINES} engines")
    idle = [e for e in range(ENGINES) if not ports.dispatches[e]]
    if idle:
        bench.fail(f"engines {idle} never dispatched")


@cocotb.test()
async def test_engine_sweep(dut):
    """d = 5 at the scaled rate and 0.5 % noise over five epochs on the
    D_MAX = 5 builds of 3, 5, 6, 7 and 8 engines (D_MAX 5 keeps the eight
    engine build fast enough for CI). One engine is retired by software
    while it runs a copy in mid-run. Every record is on L and agrees with
    the model, the retired engine gets no further dispatch, and the copy
    flags and counters stay within what the pool allows."""
    await engine_sweep(dut, "test_engine_sweep", strict=False)


@cocotb.test()
async def test_engine_sweep_voted_flags(dut):
    """The engine sweep, where in addition a voted section must be flagged
    duplicated and CNT_DUPLICATED must count voted windows, since a window
    run on three copies is flagged both and counter 1 counts windows run on
    two or more copies."""
    await engine_sweep(dut, "test_engine_sweep_voted_flags", strict=True)


# =============================================================================
# Retirement with two windows in flight
# =============================================================================

class InFlight:
    """Arranges two windows in flight on engine `victim`: window W1 runs on
    the victim and on `partners` (a dispatch of exactly these engines), the
    partners' results are held, the victim delivers its own and is idle, and
    the next window W2 is dispatched to the victim alone. The condition is
    taken from the engines' dispatch and result handshakes only."""

    def __init__(self, bench, ports, victim, partners, corrupt):
        self.bench = bench
        self.ports = ports
        self.victim = victim
        self.partners = set(partners)
        self.target = sum(1 << e for e in (victim, *partners))
        self.corrupt_w1 = corrupt
        self.armed_at = None
        self.w1 = None
        self.w2 = None
        ports.hold = self._hold
        ports.corrupt = self._corrupt

    def _w1_group(self, engine, cycle):
        launched, group = self.ports.group_of(engine, cycle)
        return self.armed_at is not None and launched is not None and \
            launched > self.armed_at and group == self.target and \
            (self.w1 is None or self.w1 == launched)

    def _hold(self, engine, cycle):
        if engine in self.partners and self._w1_group(engine, cycle):
            self.w1 = self.ports.group_of(engine, cycle)[0]
            return True
        return False

    def _corrupt(self, engine, cycle):
        return self.corrupt_w1 and engine == self.victim and \
            self._w1_group(engine, cycle)

    def arm(self):
        self.armed_at = self.bench.cycle

    async def wait(self, limit):
        """Returns once W2 runs on the victim, or fails."""
        bench, ports = self.bench, self.ports
        deadline = bench.cycle + limit
        while not (self.w1 and self.partners <= set(ports.held)):
            if bench.cycle > deadline:
                bench.fail(f"stimulus: no dispatch of exactly engines "
                           f"{self.target:b} within {limit} cycles")
            await bench.run_cycles(2)
        natural = {e: [k for k in ports.natural[e] if k > self.w1][0]
                   for e in self.partners | {self.victim}}
        if len(set(natural.values())) != 1:
            bench.fail(f"stimulus: the copies dispatched in cycle {self.w1} "
                       f"finished in different cycles {natural}, so they "
                       "were not one window")
        finished = natural[self.victim]
        bench.log.info("W1 dispatched in cycle %d to engines %s, results in "
                       "cycle %d, partners held", self.w1,
                       sorted(self.partners | {self.victim}), finished)
        deadline = bench.cycle + limit
        while True:
            launched = ports.last_dispatch(self.victim)
            if launched > finished and \
                    ports.groups[launched] == 1 << self.victim:
                break
            if launched > finished or bench.cycle > deadline:
                bench.fail(f"stimulus: after W1 engine {self.victim} got "
                           f"dispatch {launched} with engines "
                           f"{ports.groups.get(launched, 0):b}, not W2 "
                           "alone")
            await bench.run_cycles(1)
        self.w2 = launched
        bench.log.info("W2 dispatched in cycle %d to engine %d alone",
                       launched, self.victim)

    def running(self):
        """The victim has not delivered W2."""
        return not any(k > self.w2 for k in self.ports.results[self.victim])

    async def let_go(self):
        for e in sorted(self.partners):
            cocotb.start_soon(self.ports.let_go(e))
        await self.bench.run_cycles(4)

    def check_retired(self, retired_at):
        """The victim was running W2 at the retirement, delivered the
        aborted copy within AbortCycles and got no dispatch after it."""
        bench, ports = self.bench, self.ports
        after = [k for k in ports.results[self.victim] if k > self.w2]
        if not after or after[0] < retired_at - 2:
            bench.fail(f"condition not reached: engine {self.victim} "
                       f"delivered W2 (dispatched in cycle {self.w2}) in "
                       f"cycle {after[:1]}, before the retirement in cycle "
                       f"{retired_at}")
        if after[0] > retired_at + ABORT_CYCLES + 4:
            bench.fail(f"engine {self.victim} delivered W2 in cycle "
                       f"{after[0]}, more than {ABORT_CYCLES} cycles after "
                       f"the retirement in cycle {retired_at}")
        held = [[k for k in ports.results[e] if k > self.w1][0]
                for e in sorted(self.partners)]
        if min(held) <= self.w2:
            bench.fail(f"condition not reached: partner results of W1 "
                       f"presented in cycles {held}, W2 dispatched in cycle "
                       f"{self.w2}")
        late = [k for k in ports.dispatches[self.victim]
                if k > retired_at + 2]
        if late:
            bench.fail(f"retired engine {self.victim} dispatched in cycles "
                       f"{late}")
        others = [k for k, group in ports.groups.items()
                  if k > retired_at and not (group >> self.victim) & 1]
        bench.log.info("W1 %d, W2 %d, retirement %d, aborted result %d, "
                       "partners presented %s, next dispatches %s", self.w1,
                       self.w2, retired_at, after[0], held,
                       sorted(others)[:4])
        if not others:
            bench.fail("no dispatch after the retirement, so W2 was not "
                       "launched again")


async def in_flight_start(dut, name, salt, epochs=6):
    bench = await new_bench(dut, name, salt)
    d = 5 if D_MAX >= 5 else 3
    xcfg = scaled_cfg(d)
    exp = generate(d, epochs * xcfg.period + 3, 0.005, seed=bench.seed)
    await bench.configure(xcfg)
    await clear_sticky(bench, irq=("retired",))
    ports = EnginePorts(bench, dut, ENGINES, stuck_bit_of(bench))
    ports.start()
    bench.send_experiment(exp, xcfg)
    return bench, ports, xcfg


async def wait_epochs(bench, count):
    while sum(e.kind == "epoch" for e in bench.events) < count:
        await bench.run_cycles(16)


@cocotb.test()
async def test_retire_in_flight_software(dut):
    """Software retirement of an engine with two windows in flight, at
    d = 5 on the D_MAX = 5 six-engine build. Only the victim and one
    partner are enabled, so an A window runs on both and the other basis'
    A window waits. The partner's result is held, the victim delivers its
    copy of W1 and takes W2 alone. The other engines are enabled again and
    the victim is retired while it runs W2: its copy of W1 is no longer
    usable, so W1 is decided by the partner, and W2 is aborted and run
    again elsewhere. Every record is on L and agrees with the model."""
    bench, ports, xcfg = await in_flight_start(
        dut, "test_retire_in_flight_software", 41)
    victim, partner = 3, 1
    flight = InFlight(bench, ports, victim, [partner], corrupt=False)
    await wait_epochs(bench, 2)
    await bench.write("ENG_EN", (1 << victim) | (1 << partner))
    await wait_epochs(bench, 3)
    flight.arm()
    await flight.wait(limit=4 * xcfg.period * 240)
    await bench.run_cycles(6)
    if not flight.running():
        bench.fail("stimulus: engine finished W2 before the retirement")
    await bench.write("ENG_EN", (1 << ENGINES) - 1)
    op = await bench.write("ENG_RETIRE", 1 << victim)
    retired_at = op.done_cycle
    await bench.run_cycles(24)
    await flight.let_go()
    await bench.drain()
    ports.stop()
    flight.check_retired(retired_at)
    retired = await bench.read("ENG_RETIRED")
    if retired != 1 << victim:
        bench.fail(f"ENG_RETIRED 0x{retired:x}, expected engine {victim}")
    await bench.check_counters()
    check_copy_flags(bench, retired_at, ENGINES - 1)


@cocotb.test()
async def test_retire_in_flight_strikes(dut):
    """Retirement by strikes of an engine with two windows in flight, at
    d = 5 on the D_MAX = 5 five-engine build. Three engines are enabled.
    Bit 0 of the victim's data mask is forced to 1 in a window run on all
    three, so it is outvoted once. In the next such window W1 the partners'
    results are held, the victim delivers its corrupted copy and takes W2
    alone, and the held results are then presented: the victim is outvoted
    a second time and retired while it runs W2, which is aborted and run
    again elsewhere. Voted windows take the majority, so every record
    agrees with the model and is on L."""
    bench, ports, xcfg = await in_flight_start(
        dut, "test_retire_in_flight_strikes", 42)
    bench.sb.allow_mismatch = True
    victim, partners = 2, [0, 4]
    seen = {}
    irq = cocotb.start_soon(watch_irq(bench, dut, seen))
    await wait_epochs(bench, 1)
    await bench.write("ENG_EN", sum(1 << e for e in (victim, *partners)))
    await wait_epochs(bench, 2)

    # first strike: outvoted once, nothing held
    target = sum(1 << e for e in (victim, *partners))
    armed = bench.cycle
    strike = {}

    def first_corrupt(engine, cycle):
        launched, group = ports.group_of(engine, cycle)
        hit = engine == victim and launched is not None and \
            launched > armed and group == target and not strike
        if hit:
            strike["cycle"] = cycle
        return hit

    ports.corrupt = first_corrupt
    limit = bench.cycle + 4 * xcfg.period * 240
    while not strike:
        if bench.cycle > limit:
            bench.fail("stimulus: no window ran on the three engines")
        await bench.run_cycles(8)
    await bench.run_cycles(64)
    mismatches = await bench.read("CNT_MISMATCH")
    last_err = await bench.read("LAST_ERR")
    retired = await bench.read("ENG_RETIRED")
    bench.log.info("first strike in cycle %d: CNT_MISMATCH %d, LAST_ERR "
                   "0x%x", strike["cycle"], mismatches, last_err)
    if mismatches != 1 or not (last_err >> 16) & 1 or retired:
        bench.fail(f"after one outvote: CNT_MISMATCH {mismatches}, "
                   f"LAST_ERR 0x{last_err:x}, ENG_RETIRED 0x{retired:x}")

    # second strike with W1 and W2 in flight
    flight = InFlight(bench, ports, victim, partners, corrupt=True)
    flight.arm()
    await flight.wait(limit=4 * xcfg.period * 240)
    await bench.run_cycles(6)
    if not flight.running():
        bench.fail("stimulus: engine finished W2 before the held results "
                   "were presented")
    await flight.let_go()
    limit = bench.cycle + 400
    while "cycle" not in seen:
        if bench.cycle > limit:
            bench.fail("no retirement after the second outvote")
        await bench.run_cycles(2)
    retired_at = seen["cycle"]
    await bench.write("ENG_EN", (1 << ENGINES) - 1)
    await bench.drain()
    irq.cancel()
    ports.stop()
    flight.check_retired(retired_at)
    retired = await bench.read("ENG_RETIRED")
    if retired != 1 << victim:
        bench.fail(f"ENG_RETIRED 0x{retired:x}, expected engine {victim}")
    got = await bench.check_counters()
    if got["CNT_MISMATCH"] != 2:
        bench.fail(f"CNT_MISMATCH {got['CNT_MISMATCH']}, expected the two "
                   "outvotes")
    check_copy_flags(bench, retired_at, ENGINES - 1)


# =============================================================================
# D_MAX 17: distances up to the build's largest
# =============================================================================

@cocotb.test()
async def test_d17_end_to_end(dut):
    """d = 17 on the D_MAX = 17 build at the real round period of 480
    cycles with the default L and BUDGET, 0.2 % noise, Z initialized and
    read out: A_0, A_1 with B_0, and the F windows."""
    bench = await new_bench(dut, "test_d17_end_to_end", 31)
    bench.sb.full_limit = True
    d = 17
    xcfg = XCfg(d=d, c=d, u=d, init_basis=1, readout_basis=1)
    exp = generate(d, 2 * xcfg.period + 5, 0.002, seed=bench.seed,
                   init_basis=1, readout_basis=1)
    await bench.configure(xcfg)
    bench.send_experiment(exp, xcfg, period=480, gap=0.2)
    await bench.drain()
    await bench.check_counters()
    if bench.sb.tally["experiments"] != 1 or bench.sb.residual_checked != 1:
        bench.fail(f"experiments {bench.sb.tally['experiments']}, residual "
                   f"checks {bench.sb.residual_checked}")


@cocotb.test()
async def test_below_dmax17(dut):
    """Run-time distance below D_MAX on the D_MAX = 17 build: d = 3 at the
    scaled rate, then d = 11 at the real rate, back to back."""
    bench = await new_bench(dut, "test_below_dmax17", 32)
    bench.sb.full_limit = True
    items = [(scaled_cfg(3), generate(3, 3 * 6 + 2, 0.02, seed=bench.seed)),
             (XCfg(), generate(11, 2 * 22 + 3, 0.001, seed=bench.seed + 1))]
    await run_experiments(bench, items)
    await bench.check_counters()
    if bench.sb.tally["experiments"] != 2 or bench.sb.residual_checked != 2:
        bench.fail(f"experiments {bench.sb.tally['experiments']}, residual "
                   f"checks {bench.sb.residual_checked}")


# =============================================================================
# Builds
# =============================================================================

# Builds of the CI run, and builds that run only with SBQ_LONG set (make
# top-sweep), to keep the compile time of the CI run down.
SWEEP_TESTS = {
    "sweep_e3": (5, 3, ["test_engine_sweep",
                        "test_retire_in_flight_strikes"]),
    "sweep_e8": (5, 8, ["test_engine_sweep",
                        "test_retire_in_flight_software"]),
    "sweep_dmax17": (17, 4, ["test_d17_end_to_end", "test_below_dmax17"]),
    "sweep_e5": (5, 5, ["test_engine_sweep",
                        "test_retire_in_flight_strikes"]),
    "sweep_e6": (5, 6, ["test_engine_sweep",
                        "test_retire_in_flight_software"]),
    "sweep_e7": (5, 7, ["test_engine_sweep"]),
}
LONG = bool(os.environ.get("SBQ_LONG"))
long_run = pytest.mark.skipif(
    not LONG, reason="long run outside CI, set SBQ_LONG (make top-sweep)")

FORCE_VLT = """`verilator_config
forceable -module "sbq_engine" -var "result_o"
forceable -module "sbq_engine" -var "result_valid_o"
forceable -module "sbq_engine" -var "idle_o"
"""


def run_build(build, tests=None):
    d_max, engines, default = SWEEP_TESTS[build]
    tests = tests or default
    wanted = os.environ.get("SBQ_TESTCASE")
    if wanted:
        tests = [t for t in tests if t in wanted.split(",")]
        if not tests:
            pytest.skip(f"none of {wanted} runs on this build")
    # The control file is written into the build folder and goes first,
    # because the runner takes the language of the top from the last source.
    control = sbq_runner.BUILD / f"top_{build}" / "sweep_force.vlt"
    control.parent.mkdir(parents=True, exist_ok=True)
    if not control.exists() or control.read_text() != FORCE_VLT:
        control.write_text(FORCE_VLT)
    sources = [str(control)] + sbq_runner.read_filelist("sbq.f")
    sbq_runner.run(
        "sbq_top", sources, "test_top_sweep",
        f"top_{build}", parameters={"DMax": d_max, "NumEngines": engines},
        testcase=tests, seed=base_seed(1),
        extra_env={"SBQ_DMAX": str(d_max), "SBQ_ENGINES": str(engines),
                   "SBQ_SEED": str(base_seed(1)), "SBQ_BUILD": build})


def test_top_sweep_e3():
    run_build("sweep_e3")


def test_top_sweep_e8():
    run_build("sweep_e8")


def test_top_sweep_dmax17():
    run_build("sweep_dmax17")


@long_run
def test_top_sweep_e5():
    run_build("sweep_e5")


@long_run
def test_top_sweep_e6():
    run_build("sweep_e6")


@long_run
def test_top_sweep_e7():
    run_build("sweep_e7")


VOTED_FLAGS_ISSUE = (
    "a window run on three copies is flagged voted without duplicated and "
    "is not counted in CNT_DUPLICATED, against the interface "
    "specification, section Duplicate checking")


@pytest.mark.parametrize("build", [
    pytest.param("sweep_e8", marks=pytest.mark.xfail(
        reason=VOTED_FLAGS_ISSUE, strict=False)),
    pytest.param("sweep_e5", marks=[long_run, pytest.mark.xfail(
        reason=VOTED_FLAGS_ISSUE, strict=False)]),
])
def test_top_sweep_voted_flags(build):
    run_build(build, ["test_engine_sweep_voted_flags"])
