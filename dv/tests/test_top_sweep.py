# =============================================================================
# test_top_sweep.py : engine-count and D_MAX sweeps, retirement in flight
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, ValueChange
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sbq_env import (  # noqa: E402
    CLOCK_PS, STATUS_BIT, clear_sticky, generate, new_bench,
    run_experiments, scaled_cfg)
from model.constants import (  # noqa: E402
    ABORT_CYCLES, BASIS_Z, KIND_A, TAIL)
from model.experiment import XCfg  # noqa: E402
from model.record import (  # noqa: E402
    FLAG_DUPLICATED, FLAG_MISMATCH, FLAG_NOT_DECODED, FLAG_VOTED)
from model.structs import Types  # noqa: E402
from sbq_top_build import TopBuilds  # noqa: E402
from test_top import StuckTolerance  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "11"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "4"))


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
    The descriptor of every dispatch is kept in `words`, as (cycle, fields)
    per engine.
    """

    def __init__(self, bench, dut, engines, stuck_bit):
        self.bench = bench
        self.dut = dut
        self.engines = [dut.g_engine[e].u_engine for e in range(engines)]
        self.stuck_bit = stuck_bit
        self.dispatches = [[] for _ in range(engines)]
        self.words = [[] for _ in range(engines)]
        self.dispatch_t = Types(bench.cfg)["dispatch_t"]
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

    def copies(self, after=None):
        """Dispatches after cycle `after`, one per window and dispatch cycle,
        in dispatch order: the cycle, the descriptor fields of the first
        copy and the engines of every copy. Copies of one window carry one
        descriptor and start in one cycle, so a window run again later is a
        dispatch of its own."""
        out = {}
        for e in range(len(self.engines)):
            for k, f in self.words[e]:
                if after is not None and k <= after:
                    continue
                key = (k, f["kind"], f["basis"], f["win"])
                entry = out.setdefault(key, {"cycle": k, "fields": f,
                                             "engines": []})
                entry["engines"].append(e)
        return [out[key] for key in sorted(out)]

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
                self.bench.log.debug("engine %d dispatched in cycle %d", e,
                                     k)
                await ReadOnly()
                word = self.engines[e].dispatch_i.value
                self.words[e].append(
                    (k, self.dispatch_t.unpack(int(word), nested=False)))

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
            self.bench.log.debug("engine %d result in cycle %d", e, k)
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

async def retire_running(bench, ports, xcfg, seen):
    """Retires engine NUM_ENGINES / 2 by software while it runs a copy,
    after three epochs, and checks what follows at its ports and
    registers. Returns the retirement cycle."""
    victim = ENGINES // 2
    while sum(e.kind == "epoch" for e in bench.events) < 3:
        await bench.run_cycles(32)
    mark = len(ports.dispatches[victim])
    limit = bench.cycle + 4 * xcfg.period * 240
    while len(ports.dispatches[victim]) == mark:
        if bench.cycle > limit:
            bench.fail(f"stimulus: engine {victim} got no dispatch after "
                       "epoch 2")
        await bench.run_cycles(2)
    launched = ports.dispatches[victim][-1]
    await bench.wait_cycle(launched + 8)
    running = not any(k > launched for k in ports.results[victim])
    op = await bench.write("ENG_RETIRE", 1 << victim)
    retired_at = op.done_cycle
    group = ports.groups[launched]
    bench.log.info("engine %d dispatched in cycle %d with engines %s, "
                   "retired in cycle %d %s", victim, launched, f"{group:b}",
                   retired_at,
                   "while running" if running else "after its result")
    if not running:
        bench.fail(f"stimulus: engine {victim} finished its copy before "
                   "the retirement")
    await bench.drain()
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
    return retired_at


async def engine_sweep(dut, name, strict, retire=True):
    bench = await new_bench(dut, name, 21)
    d = 5 if D_MAX >= 5 else 3
    xcfg = scaled_cfg(d)
    exp = generate(d, 5 * xcfg.period + 3, 0.005, seed=bench.seed)
    await bench.configure(xcfg)
    await clear_sticky(bench, irq_en=1 << STATUS_BIT["retired"])
    ports = EnginePorts(bench, dut, ENGINES, stuck_bit_of(bench))
    ports.start()
    seen = {}
    irq = cocotb.start_soon(watch_irq(bench, dut, seen))
    bench.send_experiment(exp, xcfg)
    if not retire:
        await bench.drain()
        irq.cancel()
        ports.stop()
        retired_at = None
        if "cycle" in seen:
            bench.fail(f"retirement in cycle {seen['cycle']} with no fault")
    else:
        retired_at = await retire_running(bench, ports, xcfg, seen)
        irq.cancel()
    got = await bench.check_counters()
    pool = ENGINES - int(retire)
    dup, voted = check_copy_flags(bench, retired_at, pool, strict)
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
    if got["CNT_VOTED"] == 0:
        bench.fail(f"no window of {windows} ran on three copies with "
                   f"{ENGINES} engines")
    idle = [e for e in range(ENGINES) if not ports.dispatches[e]]
    if idle:
        bench.fail(f"engines {idle} never dispatched")


@cocotb.test()
async def test_engine_sweep(dut):
    """d = 5 at the scaled rate and 0.5 % noise over five epochs on the
    D_MAX = 5 builds of 3, 5, 6, 7 and 8 engines, where D_MAX 5 rather
    than 11 keeps compile and run time short. One engine is retired by software
    while it runs a copy in mid-run. Every record is on L and agrees with
    the model, the retired engine gets no further dispatch, and the copy
    flags and counters stay within what the pool allows."""
    await engine_sweep(dut, "test_engine_sweep", strict=False)


@cocotb.test()
async def test_engine_sweep_voted_flags(dut):
    """The engine sweep with no retirement, where in addition a voted
    section must be flagged duplicated and CNT_DUPLICATED must count voted
    windows, since a window run on three copies is flagged both and counter
    1 counts windows run on two or more copies."""
    await engine_sweep(dut, "test_engine_sweep_voted_flags", strict=True,
                       retire=False)


# =============================================================================
# Retirement with two windows in flight
# =============================================================================

class InFlight:
    """Puts two windows in flight on one engine, with three engines
    enabled. At an epoch close the A window of basis X is dispatched to a
    pair of engines and that of basis Z to the third engine (a split the
    scheduler makes with three idle engines). One engine of the pair is the
    victim and the other the partner, whose result is held, so W1 (A_k X)
    stays in flight after the victim has delivered its copy. The third
    engine is disabled while it runs A_k Z, and its result is held until
    the victim's copy of W1 is in. A_k Z then completes, B_(k-1) Z becomes
    ready with the victim the only idle enabled engine, and runs on it alone
    as W2. Everything is taken from the dispatch and result handshakes of
    the engines, and every step fails the test when it is not seen."""

    def __init__(self, bench, ports, victim, corrupt=False, avoid=None):
        self.bench = bench
        self.ports = ports
        self.victim = victim
        self.corrupt_w1 = corrupt
        self.avoid = avoid
        self.w1 = None
        self.single = None
        self.partner = None
        self.third = None
        self.victim_done = None
        self.w2 = None
        ports.hold = self._hold
        ports.corrupt = self._corrupt

    def _launched(self, engine, cycle):
        return self.ports.group_of(engine, cycle)[0]

    def _hold(self, engine, cycle):
        if self.w1 is None:
            return False
        if engine == self.partner:
            return self._launched(engine, cycle) == self.w1
        if engine == self.third:
            return self._launched(engine, cycle) == self.single and \
                self.victim_done is None
        return False

    def _corrupt(self, engine, cycle):
        return self.corrupt_w1 and self.w1 is not None and \
            engine == self.victim and self._launched(engine, cycle) == self.w1

    async def split(self, close, limit=200):
        """The pair and the single dispatched after an epoch close."""
        bench, ports = self.bench, self.ports
        while bench.cycle < close + limit:
            after = sorted(k for k in ports.groups if k > close)
            sizes = [bin(ports.groups[k]).count("1") for k in after]
            if len(after) >= 2:
                if sizes[:2] != [2, 1]:
                    bench.fail(f"stimulus: dispatches after the close in "
                               f"cycle {close} were "
                               f"{[bin(ports.groups[k]) for k in after]}, "
                               "not a pair and a single")
                return after[0], after[1]
            await bench.run_cycles(1)
        bench.fail(f"stimulus: no A dispatch within {limit} cycles of the "
                   f"close in cycle {close}")

    async def arrange(self, epochs=4):
        """Waits for an epoch whose pair holds the victim and not `avoid`,
        then sets up W1 and W2. Returns once W2 runs on the victim."""
        bench, ports = self.bench, self.ports
        closes = len([e for e in bench.events if e.kind == "epoch"])
        for _ in range(epochs):
            while len([e for e in bench.events if e.kind == "epoch"]) \
                    <= closes:
                await bench.run_cycles(4)
            closes += 1
            close = [e for e in bench.events if e.kind == "epoch"][-1]
            pair, single = await self.split(close.close.t_close)
            members = [e for e in range(len(ports.engines))
                       if (ports.groups[pair] >> e) & 1]
            # epoch 0 has no B window to become W2
            if close.close.epoch >= 1 and not close.close.final and \
                    self.victim in members and self.avoid not in members:
                break
            bench.log.info("epoch closed in cycle %d: pair %s, waiting",
                           close.close.t_close, members)
        else:
            bench.fail(f"stimulus: engine {self.victim} was not in a pair "
                       f"without engine {self.avoid} in {epochs} epochs")
        self.close = close.close
        self.partner = [e for e in members if e != self.victim][0]
        self.third = ports.groups[single].bit_length() - 1
        self.single = single
        self.w1 = pair
        bench.log.info("W1 dispatched in cycle %d to engines %d and %d, "
                       "A_k Z in cycle %d to engine %d", pair, self.victim,
                       self.partner, single, self.third)
        await bench.write("ENG_EN", (1 << self.victim) | (1 << self.partner))

        # victim's copy of W1 in, partner held
        limit = bench.cycle + 1000
        while True:
            done = [k for k in ports.results[self.victim] if k > pair]
            if done:
                break
            if bench.cycle > limit:
                bench.fail("stimulus: the victim delivered no W1 result")
            await bench.run_cycles(1)
        self.victim_done = done[0]
        if self.partner not in ports.held or \
                ports.held[self.partner][0] != self.victim_done:
            bench.fail(f"stimulus: the partner's W1 result was not held in "
                       f"the victim's result cycle {self.victim_done} "
                       f"(held {ports.held})")
        if self.third in ports.held:
            await ports.let_go(self.third)

        # W2 on the victim alone
        limit = bench.cycle + 1000
        while True:
            launched = ports.last_dispatch(self.victim)
            if launched > pair:
                break
            if bench.cycle > limit:
                bench.fail("stimulus: no W2 dispatched to the victim")
            await bench.run_cycles(1)
        if ports.groups[launched] != 1 << self.victim:
            bench.fail(f"stimulus: W2 dispatched in cycle {launched} to "
                       f"engines {ports.groups[launched]:b}, not to the "
                       "victim alone")
        self.w2 = launched
        bench.log.info("victim delivered W1 in cycle %d, W2 dispatched to "
                       "it alone in cycle %d, partner result held",
                       self.victim_done, launched)

    def running(self):
        """The victim has not delivered W2."""
        return not any(k > self.w2 for k in self.ports.results[self.victim])

    def sections(self):
        """Released sections of W1 (A_k X) and W2 (B_(k-1) Z)."""
        for ec, rec, _ in self.bench.sb.checked:
            if ec is self.close:
                return rec.sections[2], rec.sections[1]
        self.bench.fail(f"no record checked for {self.close.name}")

    async def let_go(self):
        await self.ports.let_go(self.partner)

    def check_retired(self, retired_at):
        """The victim was running W2 at the retirement while the partner's
        W1 result was still held, delivered the aborted copy within
        AbortCycles and got no dispatch after it."""
        bench, ports = self.bench, self.ports
        after = [k for k in ports.results[self.victim] if k > self.w2]
        presented = [k for k in ports.results[self.partner] if k > self.w1]
        bench.log.info("W1 %d, victim's W1 result %d, W2 %d, partner's W1 "
                       "result presented %s, retirement %d, victim's next "
                       "result %s", self.w1, self.victim_done, self.w2,
                       presented[:1], retired_at, after[:1])
        if not presented or presented[0] <= self.w2:
            bench.fail(f"condition not reached: the partner's W1 result "
                       f"was presented in cycle {presented[:1]}, W2 "
                       f"dispatched in cycle {self.w2}")
        if not after or after[0] < retired_at - 2:
            bench.fail(f"condition not reached: engine {self.victim} "
                       f"delivered W2 in cycle {after[:1]}, before the "
                       f"retirement in cycle {retired_at}")
        if after[0] > retired_at + ABORT_CYCLES + 4:
            bench.fail(f"engine {self.victim} delivered W2 in cycle "
                       f"{after[0]}, more than {ABORT_CYCLES} cycles after "
                       f"the retirement in cycle {retired_at}")
        late = [k for k in ports.dispatches[self.victim]
                if k > retired_at + 2]
        if late:
            bench.fail(f"retired engine {self.victim} dispatched in cycles "
                       f"{late}")
        again = [k for k, group in ports.groups.items()
                 if k > retired_at and not (group >> self.victim) & 1]
        if not again:
            bench.fail("no dispatch after the retirement, so W2 was not "
                       "run again")
        w1, w2 = self.sections()
        bench.log.info(f"{self.close.name}: W1 flags {w1.flags:06b} limit "
                       f"{w1.limit}, W2 flags {w2.flags:06b} limit "
                       f"{w2.limit}")
        if w2.flags & FLAG_NOT_DECODED:
            bench.fail(f"W2 released not decoded (limit {w2.limit}) although "
                       f"engines were idle after the retirement in cycle "
                       f"{retired_at}")
        if bool(w1.flags & FLAG_MISMATCH) != self.corrupt_w1:
            bench.fail(f"W1 flags {w1.flags:06b}, mismatch expected "
                       f"{self.corrupt_w1}")


async def in_flight_start(dut, name, salt, enabled, epochs=7,
                          latency_scale=2):
    """d = 5 at the scaled round period, by default with L doubled so that
    held results stay well clear of every deadline."""
    bench = await new_bench(dut, name, salt)
    d = 5 if D_MAX >= 5 else 3
    xcfg = scaled_cfg(d, latency=latency_scale * scaled_cfg(d).latency)
    exp = generate(d, epochs * xcfg.period + 3, 0.005, seed=bench.seed)
    await bench.configure(xcfg)
    await clear_sticky(bench, irq_en=1 << STATUS_BIT["retired"])
    await bench.write("ENG_EN", sum(1 << e for e in enabled))
    ports = EnginePorts(bench, dut, ENGINES, stuck_bit_of(bench))
    ports.start()
    bench.send_experiment(exp, xcfg)
    return bench, ports, xcfg


@cocotb.test()
async def test_retire_in_flight_software(dut):
    """Software retirement of an engine with two windows in flight, at
    d = 5 on the D_MAX = 5 builds, with engines 0 to 2 enabled on the
    three-engine build and 1, 3 and the last on the six- and eight-engine
    builds. W1 and W2 are set up as described for InFlight. Every engine
    is enabled again and the victim is retired while it runs W2, before the
    partner's W1 result is presented: the victim's copy of W1 is then not
    usable, so the partner decides W1, and W2 is aborted and run again on
    another engine. Every record is on L and agrees with the model."""
    enabled = (0, 1, 2) if ENGINES < 6 else (1, 3, ENGINES - 1)
    bench, ports, xcfg = await in_flight_start(
        dut, "test_retire_in_flight_software", 41, enabled=enabled)
    victim = enabled[-1] if ENGINES < 6 else 3
    flight = InFlight(bench, ports, victim)
    await flight.arrange()
    await bench.run_cycles(4)
    if not flight.running():
        bench.fail("stimulus: the victim finished W2 before the retirement")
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
    d = 5 on the D_MAX = 5 three-engine build (engines 0 to 2 enabled on a
    larger build). Bit 0 of the victim's data
    mask is forced to 1 in one A window it runs with a partner, which
    strikes it once. W1 and W2 are then set up as described for InFlight,
    with the victim's copy of W1 corrupted the same way and the pair chosen
    so that its partner is a second one. Every engine is enabled again and
    the partner's result is presented: the victim has mismatched two
    different partners and is retired while it runs W2, which is aborted
    and run again on another engine. Records are on L; masks may differ
    from the model only in sections flagged mismatch before the
    retirement."""
    bench, ports, xcfg = await in_flight_start(
        dut, "test_retire_in_flight_strikes", 42, enabled=(0, 1, 2))
    bench.sb.allow_mismatch = True
    tolerance = StuckTolerance(bench)
    bench.mismatch = tolerance
    victim = 1
    seen = {}
    irq = cocotb.start_soon(watch_irq(bench, dut, seen))

    # first strike, in the first A pair that holds the victim
    first = {}

    def corrupt_first(engine, cycle):
        launched, group = ports.group_of(engine, cycle)
        hit = engine == victim and not first and launched is not None \
            and bin(group).count("1") == 2 and \
            any(e.kind == "epoch" for e in bench.events)
        if hit:
            first["cycle"] = cycle
            first["partner"] = (group & ~(1 << victim)).bit_length() - 1
        return hit

    ports.corrupt = corrupt_first
    limit = bench.cycle + 4 * xcfg.period * 240
    while not first:
        if bench.cycle > limit:
            bench.fail("stimulus: the victim ran no copy with a partner")
        await bench.run_cycles(8)
    await bench.run_cycles(64)
    mismatches = await bench.read("CNT_MISMATCH")
    retired = await bench.read("ENG_RETIRED")
    bench.log.info("first strike in cycle %d with engine %d, CNT_MISMATCH "
                   "%d", first["cycle"], first["partner"], mismatches)
    if mismatches != 1 or retired:
        bench.fail(f"after one strike: CNT_MISMATCH {mismatches}, "
                   f"ENG_RETIRED 0x{retired:x}")

    # second partner, with W1 and W2 in flight
    flight = InFlight(bench, ports, victim, corrupt=True,
                      avoid=first["partner"])
    await flight.arrange()
    await bench.run_cycles(4)
    if not flight.running():
        bench.fail("stimulus: the victim finished W2 before the partner's "
                   "result was presented")
    await bench.write("ENG_EN", (1 << ENGINES) - 1)
    if "cycle" in seen:
        bench.fail(f"retirement in cycle {seen['cycle']}, before the "
                   "second mismatch")
    await flight.let_go()
    limit = bench.cycle + 400
    while "cycle" not in seen:
        if bench.cycle > limit:
            bench.fail("no retirement after the second mismatch")
        await bench.run_cycles(2)
    retired_at = seen["cycle"]
    tolerance.retired_at = retired_at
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
                   "strikes")
    check_copy_flags(bench, retired_at, ENGINES - 1)
    bench.log.info("masks off the model before the retirement: flagged %s, "
                   "single copy %s", tolerance.flagged, tolerance.single)


@cocotb.test()
async def test_retire_sole_copy(dut):
    """Software retirement of the engine that runs the only copy of an A
    window while the other enabled engines run the other basis' A window
    on two copies, at d = 5 on the D_MAX = 5 builds with three engines
    enabled. The window is left with no copy and must be launched again
    with its own deadline on an engine of the pair once it is free, so its
    record is decoded, equal to the model and on L. On the seed of the
    engine sweep A_2 Z is a short window whose result comes in the 14th
    cycle after its dispatch, and the retirement is written so that its
    access completes in the 10th."""
    await retire_sole_copy(dut, "test_retire_sole_copy", lead=4)


@cocotb.test()
@cocotb.parametrize(lead=[-3, -2, -1, 0, 1, 2, 3])
async def test_retire_sole_copy_lead(dut, lead):
    """The sole-copy retirement of test_retire_sole_copy with its access
    completing `lead` cycles before the result of the only copy (after it
    when negative). At every offset the window is decoded, equal to the
    model, and its record is on L. Up to two cycles after the result the
    retirement comes before the copy is used, so the window runs again on
    a free engine before its original deadline, with the limit that its
    section carries. Three cycles after the result the copy may already
    have been used."""
    await retire_sole_copy(dut, f"test_retire_sole_copy_lead/lead={lead}",
                           lead)


@cocotb.test()
@cocotb.parametrize(offset=[-3, -2, -1, 0, 1, 2, 3])
async def test_retire_sole_copy_dispatch(dut, offset):
    """The sole-copy retirement with its access completing `offset` cycles
    after the dispatch of the only copy (before it when negative). The
    engine is the one that gets that copy when nothing is retired. A copy
    dispatched to an engine whose retirement is under way is withdrawn and
    the window runs again on another engine, and a window dispatched after
    the retirement avoids the engine. Either way it is decoded, equal to
    the model, and its record is on L."""
    await retire_sole_copy(
        dut, f"test_retire_sole_copy_dispatch/offset={offset}",
        dispatch_offset=offset)


async def retire_sole_copy(dut, name, lead=None, dispatch_offset=None):
    enabled = (0, 1, 2)
    bench, ports, xcfg = await in_flight_start(
        dut, name, 21, enabled=enabled, epochs=5, latency_scale=1)
    flight = InFlight(bench, ports, victim=None)
    while sum(e.kind == "epoch" for e in bench.events) < 3:
        await bench.run_cycles(8)
    close = [e for e in bench.events if e.kind == "epoch"][-1].close
    sole = f"A_{close.epoch}Z"
    bench.sb.require_decoded = {sole}

    # the access completes two cycles after it starts
    if dispatch_offset is None:
        pair, single = await flight.split(close.t_close)
        victim = ports.groups[single].bit_length() - 1
        await bench.wait_cycle(single + SOLE_RESULT - 2 - lead)
    else:
        victim = SOLE_ENGINE
        await bench.wait_cycle(close.t_close + SOLE_DISPATCH - 2
                               + dispatch_offset)
    op = await bench.write("ENG_RETIRE", 1 << victim)
    retired_at = op.done_cycle
    if dispatch_offset is not None:
        pair, single = await flight.split(close.t_close)
    busy = [e for e in enabled if e != victim
            and not any(k > pair for k in ports.results[e])]
    bench.log.info("A_k X on engines %s from cycle %d, A_k Z on engines %s "
                   "from cycle %d, engine %d retired in cycle %d, engines "
                   "still running %s", f"{ports.groups[pair]:b}", pair,
                   f"{ports.groups[single]:b}", single, victim, retired_at,
                   busy)
    await bench.drain()
    ports.stop()

    # the stimulus hit the intended cycle
    if dispatch_offset is None:
        after = [k for k in ports.results[victim] if k > single]
        if not after or after[0] != single + SOLE_RESULT or \
                after[0] - retired_at != lead:
            bench.fail(f"stimulus: result of the sole copy in cycles "
                       f"{after[:1]}, expected {single + SOLE_RESULT}, "
                       f"{lead} cycles after the retirement in cycle "
                       f"{retired_at}")
    elif single != close.t_close + SOLE_DISPATCH or \
            retired_at - single != dispatch_offset:
        bench.fail(f"stimulus: A_k Z dispatched in cycle {single}, expected "
                   f"{close.t_close + SOLE_DISPATCH}, retirement in cycle "
                   f"{retired_at}")
    if len(busy) != 2:
        bench.fail("stimulus: the pair finished before the retirement")

    again = sorted(k for k, group in ports.groups.items()
                   if k > single and not (group >> victim) & 1)
    late = [k for k, group in ports.groups.items()
            if k > retired_at + RETIRE_DISPATCH and (group >> victim) & 1]
    if late:
        bench.fail(f"engine {victim} dispatched in cycles {late} after its "
                   f"retirement in cycle {retired_at}")
    bench.log.info("dispatches after A_k Z %s", again[:6])

    # the window of the sole copy, and where it ran again
    first = [c for c in ports.copies() if c["cycle"] == single]
    if len(first) != 1 or first[0]["fields"]["kind"] != KIND_A or \
            first[0]["fields"]["basis"] != BASIS_Z:
        bench.fail(f"stimulus: dispatch of cycle {single} is not A_k Z "
                   f"alone: {first}")
    key = [first[0]["fields"][f] for f in ("kind", "basis", "win")]
    reruns = [c for c in ports.copies(after=single)
              if [c["fields"][f] for f in ("kind", "basis", "win")] == key
              and c["cycle"] < close.release]
    section = None
    for ec, rec, _ in bench.sb.checked:
        if ec is close:
            section = rec.sections[3]
    if section is None:
        bench.fail(f"no record checked for {close.name}")
    budget = xcfg.budget
    deadline = close.release - TAIL - budget
    bench.log.info("%s: %s flags %s limit %d, run again %s", close.name,
                   sole, f"{section.flags:06b}", section.limit,
                   [(c["cycle"], c["engines"], c["fields"]["limit"])
                    for c in reruns])
    if section.flags & FLAG_NOT_DECODED:
        bench.fail(f"{sole} released not decoded after the retirement of "
                   f"engine {victim}")
    if dispatch_offset is None:
        needed = lead >= -SOLE_RACE
    else:
        needed = victim in first[0]["engines"]
    if needed and not reruns:
        bench.fail(f"{sole} was not run again after the retirement of "
                   f"engine {victim} in cycle {retired_at}, which met its "
                   f"only copy (result {lead} cycles after it)"
                   if dispatch_offset is None else
                   f"{sole} was not run again after its copy on engine "
                   f"{victim} was withdrawn")
    if reruns:
        last = reruns[-1]
        if victim in last["engines"]:
            bench.fail(f"{sole} run again in cycle {last['cycle']} on the "
                       f"retired engine {victim}")
        if last["cycle"] >= deadline:
            bench.fail(f"{sole} run again in cycle {last['cycle']}, at or "
                       f"after its deadline {deadline}")
        if last["fields"]["limit"] != section.limit:
            bench.fail(f"{sole} ran again with limit "
                       f"{last['fields']['limit']}, its section carries "
                       f"{section.limit}")
        room = deadline - last["cycle"]
        if room > budget + SOLE_LIMIT_SLACK and section.limit != budget:
            bench.fail(f"{sole} ran again in cycle {last['cycle']}, "
                       f"{room} cycles before its deadline, with limit "
                       f"{section.limit} instead of BUDGET {budget}")
    await bench.check_counters()


# A_2 Z on the seed of the sweep: its dispatch after the epoch close, its
# engine, and its result after the dispatch, in cycles of the bench
SOLE_DISPATCH = 34
SOLE_ENGINE = 1
SOLE_RESULT = 14

# A retirement access that completes up to this many cycles after the result
# of the only copy still reaches the verdict, so the window runs again.
SOLE_RACE = 2

# Cycles between a dispatch on the engine ports and the cycle from which
# the scheduler counts the limit, allowed either way
SOLE_LIMIT_SLACK = 8

# The register, the checker and the scheduler each take one cycle, so an
# engine can still be dispatched three cycles after the retirement access.
RETIRE_DISPATCH = 3


# =============================================================================
# Pairing across epochs
# =============================================================================

def pairing_engines(count):
    """Enabled engines of a pairing run: all of them, or on a larger build
    engines 0, 1 and the last, so that the enabled set has a hole."""
    if count == ENGINES:
        return tuple(range(ENGINES))
    return tuple(range(count - 1)) + (ENGINES - 1,)


def epoch_dispatches(bench, ports):
    """Dispatches of each epoch of the run: those from the close of the
    epoch to the next close, which at the scaled rate hold the A windows
    of the epoch and the B windows released with them."""
    closes = [e.close.t_close for e in bench.events if e.kind == "epoch"]
    per_epoch = [[] for _ in closes]
    for copy in ports.copies():
        n = sum(t <= copy["cycle"] for t in closes) - 1
        if n < 0:
            bench.fail(f"dispatch in cycle {copy['cycle']} before the first "
                       "epoch close")
        per_epoch[n].append(copy)
    return per_epoch


def copy_name(copy):
    fields = copy["fields"]
    return f"{'ABF?'[fields['kind']]}{'XZ'[fields['basis']]}"


async def pairing_run(dut, name, count):
    bench = await new_bench(dut, name, 51)
    enabled = pairing_engines(count)
    d = 5 if D_MAX >= 5 else 3
    xcfg = scaled_cfg(d)
    exp = generate(d, PAIRING_EPOCHS * xcfg.period + 3, 0.005,
                   seed=bench.seed)
    await bench.configure(xcfg)
    await clear_sticky(bench, irq_en=0)
    await bench.write("ENG_EN", sum(1 << e for e in enabled))
    ports = EnginePorts(bench, dut, ENGINES, stuck_bit_of(bench))
    ports.start()
    bench.send_experiment(exp, xcfg)
    await bench.drain()
    ports.stop()
    await bench.check_counters()

    # copies of every window of the epochs before the final one
    per_epoch = epoch_dispatches(bench, ports)[:-1]
    if len(per_epoch) < PAIRING_EPOCHS:
        bench.fail(f"stimulus: {len(per_epoch)} epochs before the final "
                   f"one, expected {PAIRING_EPOCHS}")
    flags = {}
    for ec, rec, _ in bench.sb.checked:
        for sec in rec.sections:
            flags[(ec.epoch, sec.kind, sec.basis)] = sec.flags
    met = []
    for n, copies in enumerate(per_epoch):
        partners = {e: set() for e in enabled}
        for copy in copies:
            engines = copy["engines"]
            stray = [e for e in engines if e not in enabled]
            if stray:
                bench.fail(f"epoch {n}: disabled engines {stray} dispatched "
                           f"in cycle {copy['cycle']}")
            key = (n, copy["fields"]["kind"], copy["fields"]["basis"])
            copied = flags.get(key, 0) & (FLAG_DUPLICATED | FLAG_VOTED)
            if bool(copied) != (len(engines) > 1):
                bench.fail(f"epoch {n}: {copy_name(copy)} dispatched in "
                           f"cycle {copy['cycle']} to engines {engines}, "
                           f"section flags {flags.get(key, 0):06b}")
            for e in engines:
                partners[e] |= set(engines) - {e}
        met.append(partners)
        bench.log.info("epoch %d: %s", n, ", ".join(
            f"{copy_name(c)} {c['engines']}" for c in copies))

    # every engine meets two partners in any two consecutive epochs
    short = []
    for n in range(len(met) - 1):
        for e in enabled:
            seen = met[n][e] | met[n + 1][e]
            if len(seen) < 2:
                short.append(f"epochs {n} and {n + 1}: engine {e} met "
                             f"{sorted(seen)}")
    if short:
        bench.fail(f"with {count} enabled engines {enabled}, an engine "
                   f"met fewer than two partners in two consecutive "
                   f"epochs: " + "; ".join(short))


@cocotb.test()
@cocotb.parametrize(count=[n for n in (3, 4) if n <= ENGINES])
async def test_pairing_epochs(dut, count):
    """d = 5 at the scaled rate and 0.5 % noise over eight epochs, with
    `count` engines enabled (all of them, or engines 0, 1 and the last on a
    larger build). The copies of every window are taken from the dispatch
    ports and checked against the duplicated and voted flags of its
    section. With three or more enabled engines every engine must run
    copies with at least two different partners within every two
    consecutive epochs."""
    await pairing_run(dut, f"test_pairing_epochs/count={count}", count)


# Epochs of the pairing run before the final one
PAIRING_EPOCHS = 8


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

SOLE_COPY_TESTS = (
    ["test_retire_sole_copy"]
    + [f"test_retire_sole_copy_lead/lead={lead}" for lead in range(-3, 4)]
    + [f"test_retire_sole_copy_dispatch/offset={offset}"
       for offset in range(-3, 4)])

# Tests that fail on the current RTL, with their known issues
PAIRING_THREE = ("with three enabled engines the A-window offset moves by one "
                 "engine per epoch, so two engines meet a single partner in "
                 "some pairs of consecutive epochs (two partners within three "
                 "epochs only)")
KNOWN_ISSUES = {
    "test_pairing_epochs/count=3": PAIRING_THREE,
}

# CI runs the engine sweep on the five-, seven- and eight-engine builds, so
# every shipped build has a top-level test, and leaves out the six-engine
# build. make top-sweep runs every test of every build.
CI_TESTS = ["test_engine_sweep"]

BUILDS = TopBuilds("test_top_sweep", {
    "e3": (5, 3, ["test_retire_in_flight_strikes",
                  "test_retire_in_flight_software",
                  "test_engine_sweep",
                  "test_engine_sweep_voted_flags",
                  "test_pairing_epochs/count=3"] + SOLE_COPY_TESTS),
    "e4": (5, 4, ["test_pairing_epochs/count=3",
                  "test_pairing_epochs/count=4"]),
    "dmax17": (17, 4, ["test_d17_end_to_end", "test_below_dmax17"]),
    "e5": (5, 5, ["test_engine_sweep", "test_retire_in_flight_strikes"],
           CI_TESTS),
    "e6": (5, 6, ["test_engine_sweep", "test_retire_in_flight_software"],
           []),
    "e7": (5, 7, ["test_engine_sweep"], CI_TESTS),
    "e8": (5, 8, ["test_engine_sweep", "test_retire_in_flight_software",
                  "test_retire_sole_copy", "test_engine_sweep_voted_flags"],
           CI_TESTS),
}, known=KNOWN_ISSUES)

globals().update(BUILDS.pytest_functions())
