# =============================================================================
# test_top_meet.py : stream events that meet, at the top ports
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, ReadOnly, ValueChange
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sbq_env import (  # noqa: E402
    CLOCK_PS, REG, RESET_GRACE, STATUS_BIT, Packet, base_seed, clear_sticky,
    generate, new_bench, packets_of, scaled_cfg)
from sbq_top_build import TopBuilds  # noqa: E402
from model.experiment import scaled_rates  # noqa: E402
from model.record import (  # noqa: E402
    FLAG_DUPLICATED, FLAG_MISMATCH, FLAG_NOT_DECODED, FLAG_VOTED)
from model.structs import Types  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "3"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "2"))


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
# Engine ports inside the top
# =============================================================================

class EngineWatch:
    """Dispatch, abort and result cycles at the ports of every engine. The
    tests use them to place their register writes and to confirm that the
    dispatch they aimed at took place; every outcome is checked at the top
    ports and in the registers. With `hang` set to (engine, dispatch cycle)
    that copy's result is hidden, with idle_o held low, until the engine's
    abort_i rises, and the copy then answers with one aborted result in the
    next cycle, as an engine that hangs until it is aborted."""

    def __init__(self, bench, dut):
        self.bench = bench
        self.dut = dut
        self.engines = [dut.g_engine[e].u_engine for e in range(ENGINES)]
        types = Types(bench.cfg)
        self.dispatch_t = types["dispatch_t"]
        self.aborted_bit = 1 << types["result_t"].offsets()["aborted"][0]
        self.dispatches = []       # (cycle, engine, kind, basis)
        self.aborts = []           # (cycle, engine)
        self.results = []          # (cycle, engine, aborted)
        self.hang = None
        self.hidden = None
        self.tasks = [cocotb.start_soon(self._run())]
        self.tasks += [cocotb.start_soon(self._hide(e))
                       for e in range(ENGINES)]

    def cycle_now(self):
        now = int(get_sim_time(unit="ps"))
        return (now - self.bench.t_start) // CLOCK_PS

    def clear(self):
        self.dispatches, self.aborts, self.results = [], [], []
        self.hang = None
        self.hidden = None

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def groups(self, after):
        """Dispatches after cycle `after`: cycle, kind, basis and engines."""
        out = {}
        for k, e, kind, basis in self.dispatches:
            if k > after:
                out.setdefault((k, kind, basis), []).append(e)
        return [(k, kind, basis, sorted(es))
                for (k, kind, basis), es in sorted(out.items())]

    async def _run(self):
        falling = FallingEdge(self.dut.clk_i)
        read_only = ReadOnly()
        while True:
            await falling
            k = self.cycle_now()
            await read_only
            for e, eng in enumerate(self.engines):
                if int(eng.dispatch_valid_i.value):
                    fields = self.dispatch_t.unpack(
                        int(eng.dispatch_i.value), nested=False)
                    self.dispatches.append((k, e, fields["kind"],
                                            fields["basis"]))
                if int(eng.abort_i.value):
                    self.aborts.append((k, e))
                if int(eng.result_valid_o.value):
                    value = int(eng.result_o.value)
                    self.results.append(
                        (k, e, int(bool(value & self.aborted_bit))))

    async def _hide(self, e):
        eng = self.engines[e]
        while True:
            await ValueChange(eng.result_valid_o)
            if not int(eng.result_valid_o.value) or self.hang is None \
                    or self.hidden is not None:
                continue
            engine, launch = self.hang
            if engine != e or not any(
                    k == launch and x == e for k, x, _, _ in self.dispatches):
                continue
            value = int(eng.result_o.value)
            eng.result_valid_o.value = Force(0)
            eng.idle_o.value = Force(0)
            self.hidden = self.cycle_now() + 1
            self.bench.log.info("engine %d: result of the copy dispatched "
                                "in cycle %d hidden", e, launch)
            while not int(eng.abort_i.value):
                await FallingEdge(self.dut.clk_i)
                await ReadOnly()
            await FallingEdge(self.dut.clk_i)
            eng.result_o.value = Force(value | self.aborted_bit)
            eng.result_valid_o.value = Force(1)
            self.bench.log.info("engine %d: aborted result in cycle %d", e,
                                self.cycle_now())
            await FallingEdge(self.dut.clk_i)
            eng.result_valid_o.value = Force(0)
            for _ in range(8):
                await FallingEdge(self.dut.clk_i)
            eng.result_o.value = Release()
            eng.result_valid_o.value = Release()
            eng.idle_o.value = Release()
            self.hang = None


# =============================================================================
# Trials of one experiment after a core reset
# =============================================================================

ENGINE_MASK = (1 << ENGINES) - 1

class Trials:
    """Runs one experiment again and again, each time straight after a
    core reset with its packets at the same cycles from a start cycle, so
    that its dispatches fall in the same cycles from that start as in the
    first run, which learns them."""

    def __init__(self, bench, watch, xcfg, exp):
        self.bench = bench
        self.watch = watch
        self.xcfg = xcfg
        self.exp = exp
        self.period = scaled_rates(xcfg.d)[0]
        self.accepted = None
        self.learned = None

    async def fresh_core(self):
        bench = self.bench
        fall = bench.cycle + 4
        bench.pulse_reset("core", fall, 12)
        await bench.wait_cycle(fall + 12 + RESET_GRACE)
        bench.apb.max_gap = 0
        await bench.write("ENG_EN", ENGINE_MASK)
        await bench.wait_core_ready()
        await clear_sticky(bench)
        await bench.run_cycles(8)

    async def run(self, name, writes=(), hang=None):
        """One trial. writes are (name, data, done) with done the cycle,
        from the start, in which the write must complete; hang is (engine,
        dispatch cycle from the start). Returns the start cycle and the
        write operations."""
        bench = self.bench
        await self.fresh_core()
        start = bench.cycle + 32
        self.watch.clear()
        if hang is not None:
            self.watch.hang = (hang[0], start + hang[1])
        packets = packets_of(self.exp, self.period)
        ops = [bench.apb_submit(REG[reg], True, data, at=start + done - 1)
               for reg, data, done in sorted(writes, key=lambda w: w[2])]
        bench.send(packets, start=start)
        await bench.drain()
        for op, (reg, _, done) in zip(ops, sorted(writes,
                                                  key=lambda w: w[2])):
            if op.done_cycle != start + done or op.err:
                bench.fail(f"{name}: stimulus: {reg} write done in cycle "
                           f"{op.done_cycle - start} from the start, wanted "
                           f"{done}, pslverr {op.err}")
        accepted = [k - start for p in packets for k in p.accepted]
        if self.accepted is None:
            self.accepted = accepted
        elif accepted != self.accepted:
            bench.fail(f"{name}: stimulus: beats accepted in other cycles "
                       "than in the first run")
        return start, ops

    async def learn(self):
        start, _ = await self.run("first run")
        self.learned = [(k - start, kind, basis, es) for k, kind, basis, es
                        in self.watch.groups(start)]
        self.bench.log.info("dispatches of the first run (cycle from the "
                            "start, kind, basis, engines): %s", self.learned)
        self.check_clean(start, "first run")
        return self.learned

    def target(self, copies):
        """The first dispatch of the first run with `copies` engines."""
        for item in self.learned:
            if len(item[3]) == copies:
                return item
        self.bench.fail(f"stimulus: no dispatch on {copies} engines in the "
                        f"first run: {self.learned}")

    def section(self, start, cycle, kind, basis):
        """Record section of the window dispatched in `cycle`: its epoch is
        the last one closed before the dispatch."""
        bench = self.bench
        epochs = [(ec, rec) for ec, rec, _ in bench.sb.checked
                  if start <= ec.t_close < cycle]
        if not epochs:
            bench.fail(f"no epoch closed between {start} and {cycle}")
        ec, rec = max(epochs, key=lambda item: item[0].t_close)
        for sec in rec.sections:
            if sec.kind == kind and sec.basis == basis:
                return ec, sec
        bench.fail(f"no section of kind {kind} basis {basis} in {ec.name}")

    def sections(self, start):
        return [sec for ec, rec, _ in self.bench.sb.checked
                if ec.t_close >= start for sec in rec.sections]

    async def registers(self, start):
        """ENG_RETIRED, STATUS and the counters after a trial, with the
        window count, mismatch and backstop checked."""
        bench = self.bench
        await bench.run_cycles(16)
        got = {name: await bench.read(name) for name in
               ("ENG_RETIRED", "STATUS", "CNT_WINDOWS", "CNT_MISMATCH",
                "CNT_DUPLICATED")}
        problems = []
        count = len(self.sections(start))
        if got["CNT_WINDOWS"] != count:
            problems.append(f"CNT_WINDOWS {got['CNT_WINDOWS']} for {count} "
                            "sections")
        if got["CNT_MISMATCH"] or (got["STATUS"] >> STATUS_BIT["mismatch"]) \
                & 1:
            problems.append(f"CNT_MISMATCH {got['CNT_MISMATCH']}, STATUS "
                            f"0x{got['STATUS']:03x} with no fault")
        if (got["STATUS"] >> STATUS_BIT["backstop"]) & 1:
            problems.append("STATUS.backstop set")
        return got, problems

    def check_clean(self, start, name):
        for sec in self.sections(start):
            if sec.flags & (FLAG_NOT_DECODED | FLAG_MISMATCH):
                self.bench.fail(f"{name}: section flags {sec.flags:06b}")


def settle_problems(bench, failures, name, problems):
    if problems:
        text = f"{name}: " + "; ".join(problems)
        bench.log.error("seed %d %s", bench.seed, text)
        failures.append(text)


async def meet_bench(dut, name, salt):
    """A d = 3 experiment whose first run dispatches a window on both
    engines and one on a single engine, taken from the first seeds that
    give both."""
    bench = await new_bench(dut, name, salt)
    d = 3
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)
    watch = EngineWatch(bench, dut)
    for n in range(8):
        exp = generate(d, 2 * xcfg.period + 1, 0.02, seed=base_seed(1) + n)
        trials = Trials(bench, watch, xcfg, exp)
        learned = await trials.learn()
        if {1, 2} <= {len(item[3]) for item in learned}:
            return bench, watch, trials
    bench.fail("stimulus: no experiment seed gives a window on both engines "
               "and one on a single engine")


# =============================================================================
# ENG_RETIRE and ENG_EN against a dispatch
# =============================================================================

@cocotb.test()
async def test_retire_meets_dispatch(dut):
    """ENG_RETIRE of an engine completing so that a dispatch that takes
    that engine falls in cycle w + 1 to w + 4, for a window on both engines
    (each engine in turn) and for a window on one engine alone. From
    w + 1 to w + 3 the copy is withdrawn and never compared, so the section
    is not flagged duplicated or mismatch, and a window left with no copy
    runs again and is decoded. From w + 4 the dispatch does not take the
    engine. The engine shows in ENG_RETIRED with STATUS.retired, and every
    record leaves at T_close + L and agrees with the model."""
    bench, watch, trials = await meet_bench(dut, "test_retire_meets_dispatch",
                                            3)
    failures = []
    cases = []
    pair = trials.target(2)
    solo = trials.target(1)
    for target in (pair, solo):
        for engine in target[3]:
            cases += [(target, engine, k) for k in (1, 2, 3, 4)]
    for (at, kind, basis, engines), engine, k in cases:
        name = (f"ENG_RETIRE of engine {engine} at w, dispatch of "
                f"{'ABF'[kind]} {'XZ'[basis]} on {engines} at w + {k}")
        start, ops = await trials.run(
            name, [("ENG_RETIRE", 1 << engine, at - k)])
        w = ops[0].done_cycle
        dispatch = start + at
        problems = []
        took = [e for kk, e, _, _ in watch.dispatches if kk == dispatch]
        later = [kk - w for kk, e, _, _ in watch.dispatches
                 if e == engine and kk >= w + 4]
        if k < 4 and engine not in took:
            problems.append(f"stimulus: the dispatch in w + {k} took "
                            f"engines {took}")
        if later:
            problems.append(f"engine {engine} dispatched in cycles w + "
                            f"{later} after its retirement")
        aborts = [kk - w for kk, e in watch.aborts if e == engine and kk > w]
        ec, sec = trials.section(start, dispatch, kind, basis)
        if sec.flags & (FLAG_DUPLICATED | FLAG_VOTED | FLAG_MISMATCH |
                        FLAG_NOT_DECODED):
            problems.append(f"{ec.name} {'ABF'[kind]} {'XZ'[basis]} flags "
                            f"{sec.flags:06b}, expected no copy flag and "
                            "decoded")
        got, more = await trials.registers(start)
        problems += more
        if got["ENG_RETIRED"] != 1 << engine or \
                not (got["STATUS"] >> STATUS_BIT["retired"]) & 1:
            problems.append(f"ENG_RETIRED 0x{got['ENG_RETIRED']:x}, STATUS "
                            f"0x{got['STATUS']:03x}")
        bench.log.info("%s: aborts of the engine in w + %s, section flags "
                       "%s limit %d", name, aborts, f"{sec.flags:06b}",
                       sec.limit)
        settle_problems(bench, failures, name, problems)
    watch.stop()
    if failures:
        bench.fail(f"{len(failures)} of {len(cases)} cases differ from "
                   "section Requests that meet in the core: "
                   + " | ".join(failures))


@cocotb.test()
async def test_enable_meets_dispatch(dut):
    """ENG_EN cleared for one engine, completing so that a dispatch of a
    window on both engines falls in cycle w + 1 to w + 3, each engine in
    turn, and set again once the copies are done. In w + 1 and w + 2 the
    copy runs to its end and is compared, so the section is flagged
    duplicated. From w + 3 the dispatch does not take the engine, so the
    section is not. Every record leaves at T_close + L and agrees with the
    model."""
    bench, watch, trials = await meet_bench(dut, "test_enable_meets_dispatch",
                                            4)
    failures = []
    at, kind, basis, engines = trials.target(2)
    cases = [(engine, k) for engine in engines for k in (1, 2, 3)]
    for engine, k in cases:
        name = (f"ENG_EN without engine {engine} at w, dispatch of "
                f"{'ABF'[kind]} {'XZ'[basis]} on {engines} at w + {k}")
        start, ops = await trials.run(name, [
            ("ENG_EN", ENGINE_MASK & ~(1 << engine), at - k),
            ("ENG_EN", ENGINE_MASK, at + trials.xcfg.budget + 64)])
        w = ops[0].done_cycle
        dispatch = start + at
        problems = []
        took = [e for kk, e, _, _ in watch.dispatches if kk == dispatch]
        between = [kk - w for kk, e, _, _ in watch.dispatches
                   if e == engine and w + 3 <= kk <= ops[1].done_cycle + 2]
        if k < 3 and engine not in took:
            problems.append(f"stimulus: the dispatch in w + {k} took "
                            f"engines {took}")
        if between:
            problems.append(f"disabled engine {engine} dispatched in cycles "
                            f"w + {between}")
        ec, sec = trials.section(start, dispatch, kind, basis)
        want = FLAG_DUPLICATED if k < 3 else 0
        if sec.flags & (FLAG_DUPLICATED | FLAG_VOTED | FLAG_MISMATCH |
                        FLAG_NOT_DECODED) != want:
            problems.append(f"{ec.name} {'ABF'[kind]} {'XZ'[basis]} flags "
                            f"{sec.flags:06b}, expected "
                            f"{'duplicated' if want else 'no copy flag'}")
        got, more = await trials.registers(start)
        problems += more
        if got["ENG_RETIRED"] or (got["STATUS"] >> STATUS_BIT["retired"]) \
                & 1:
            problems.append(f"ENG_RETIRED 0x{got['ENG_RETIRED']:x}, STATUS "
                            f"0x{got['STATUS']:03x}")
        if k < 3 and not got["CNT_DUPLICATED"]:
            problems.append("CNT_DUPLICATED 0")
        bench.log.info("%s: section flags %s", name, f"{sec.flags:06b}")
        settle_problems(bench, failures, name, problems)
    watch.stop()
    if failures:
        bench.fail(f"{len(failures)} of {len(cases)} cases differ from "
                   "section Requests that meet in the core: "
                   + " | ".join(failures))


# =============================================================================
# Retirement against a deadline abort
# =============================================================================

# Completion of the ENG_RETIRE write, from the deadline abort of the first
# run, around the cycle in which the retirement reaches the checker
DEADLINE_OFFSETS = range(-6, 2)


@cocotb.test()
async def test_retire_meets_deadline(dut):
    """A window copy that hangs until its deadline abort, with ENG_RETIRE
    of its engine completing from six cycles before to one after that
    abort, for a window on both engines and for one alone. The copy ends
    once, so the window of two copies takes the other copy's result, not
    flagged duplicated or mismatch, and the lone window, queued again with
    its deadline passed, is released not decoded with empty masks. Its
    limit field is logged, not checked, because the cycle in which a
    retirement reaches the checker is not seen at the ports. The
    window count equals the sections, no mismatch is counted, the engine
    shows in ENG_RETIRED with STATUS.retired, and every record leaves at
    T_close + L and agrees with the model."""
    bench, watch, trials = await meet_bench(dut, "test_retire_meets_deadline",
                                            5)
    bench.sb.allow_not_decoded = True
    bench.sb.allow_lost = True
    failures = []
    targets = [trials.target(2), trials.target(1)]
    total = 0
    for at, kind, basis, engines in targets:
        engine = engines[-1]
        label = (f"{'ABF'[kind]} {'XZ'[basis]} on {engines}, engine "
                 f"{engine} hangs")
        start, _ = await trials.run(label, hang=(engine, at))
        aborts = [k - start for k, e in watch.aborts if e == engine
                  and k > start + at]
        if not aborts:
            bench.fail(f"{label}: stimulus: no deadline abort")
        deadline = aborts[0]
        bench.log.info("%s: deadline abort in cycle %d from the start",
                       label, deadline)
        for offset in DEADLINE_OFFSETS:
            total += 1
            name = f"{label}, ENG_RETIRE at deadline abort {offset:+d}"
            start, ops = await trials.run(
                name, [("ENG_RETIRE", 1 << engine, deadline + offset)],
                hang=(engine, at))
            dispatch = start + at
            problems = []
            ended = [k - start for k, e, aborted in watch.results
                     if e == engine and k > dispatch]
            ec, sec = trials.section(start, dispatch, kind, basis)
            flags = sec.flags & (FLAG_DUPLICATED | FLAG_VOTED |
                                 FLAG_MISMATCH | FLAG_NOT_DECODED)
            if len(engines) == 2 and flags:
                problems.append(f"{ec.name} section flags {sec.flags:06b}, "
                                "expected decoded with no copy flag")
            if len(engines) == 1 and (flags != FLAG_NOT_DECODED or
                                      sec.data_mask or sec.cross_lo or
                                      sec.cross_hi):
                problems.append(f"{ec.name} section flags {sec.flags:06b} "
                                "or masks set, expected not decoded and "
                                "empty")
            got, more = await trials.registers(start)
            problems += more
            if got["ENG_RETIRED"] != 1 << engine or \
                    not (got["STATUS"] >> STATUS_BIT["retired"]) & 1:
                problems.append(f"ENG_RETIRED 0x{got['ENG_RETIRED']:x}, "
                                f"STATUS 0x{got['STATUS']:03x}")
            bench.log.info("%s: retirement done in %d, aborts in %s, results "
                           "in %s, flags %s limit %d", name,
                           ops[0].done_cycle - start,
                           [k - start for k, e in watch.aborts
                            if e == engine and k > dispatch], ended,
                           f"{sec.flags:06b}", sec.limit)
            settle_problems(bench, failures, name, problems)
    watch.stop()
    if failures:
        bench.fail(f"{len(failures)} of {total} cases differ from section "
                   "Requests that meet in the core: " + " | ".join(failures))


# =============================================================================
# Build
# =============================================================================

BUILDS = TopBuilds("test_top_meet", {
    "dmax3_e2": (3, 2, ["test_closing_length_error", "test_abort_after_close",
                        "test_retire_meets_dispatch",
                        "test_enable_meets_dispatch",
                        "test_retire_meets_deadline"]),
})

globals().update(BUILDS.pytest_functions())
