# =============================================================================
# test_top_stuck.py : stuck nodes inside one engine, duplicated share
# =============================================================================

import json
import os
import re
import sys
import threading
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import RisingEdge, Timer, ValueChange, with_timeout
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_runner  # noqa: E402
from sbq_env import (  # noqa: E402
    CLOCK_PS, STATUS_BIT, clear_sticky, generate, new_bench, scaled_cfg)
from model.constants import Cfg  # noqa: E402
from model.experiment import XCfg  # noqa: E402
from model.experiment import epoch_windows  # noqa: E402
from model.record import (  # noqa: E402
    FLAG_DUPLICATED, FLAG_MISMATCH, FLAG_OVERFLOW, FLAG_VOTED)
from model.structs import Types  # noqa: E402
from sbq_top_build import (  # noqa: E402
    FORCE_VLT, TopBuilds, cocotb_outcomes, top_sources)
from test_top import (  # noqa: E402
    StuckTolerance, section_spans, watch_retirement)

D_MAX = int(os.environ.get("SBQ_DMAX", "11"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "4"))
CHECK_FIELDS = ("overflow", "steps", "grow_sig", "fuse_check", "peel_sig",
                "data_mask", "cross_lo", "cross_hi")


# =============================================================================
# Fault and monitors
# =============================================================================

class StuckRamBit:
    """Holds one read-data bit of a RAM wrapper at a fixed value. The
    control file makes rdata_o forceable, and the simulator then exposes a
    force enable and a force value for it, so one bit is forced and the
    others keep their own values."""

    def __init__(self, ram, bit, value):
        self.enable = getattr(ram, "rdata_o__VforceEn")
        self.forced = getattr(ram, "rdata_o__VforceVal")
        self.width = len(ram.rdata_o)
        if bit >= self.width:
            raise ValueError(f"bit {bit} outside rdata_o[{self.width - 1}:0]")
        self.bit = bit
        self.value = value

    async def apply(self):
        # leave the read-only phase of the bench's sampling first
        await Timer(1, unit="ps")
        self.forced.value = self.value << self.bit
        self.enable.value = 1 << self.bit

    async def remove(self):
        await Timer(1, unit="ps")
        self.enable.value = 0


class ResultLog:
    """Every result presented by every engine, so that the copies of one
    window can be compared field by field. Copies of one window carry the
    same win and are dispatched in one cycle, so their results lie less
    than one work limit apart."""

    def __init__(self, bench, dut):
        self.bench = bench
        self.layout = Types(Cfg(D_MAX, ENGINES))["result_t"]
        self.engines = [dut.g_engine[e].u_engine for e in range(ENGINES)]
        self.results = []
        self.tasks = [cocotb.start_soon(self._watch(e))
                      for e in range(ENGINES)]

    async def _watch(self, engine):
        port = self.engines[engine]
        while True:
            await ValueChange(port.result_valid_o)
            if int(port.result_valid_o.value):
                now = int(get_sim_time(unit="ps"))
                cycle = (now - self.bench.t_start) // CLOCK_PS
                fields = self.layout.unpack(port.result_o.value.to_unsigned())
                self.results.append((cycle, engine, fields))

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def compare(self, faulty, until, span):
        """Windows of the faulty engine up to cycle `until` that another
        engine also finished: (compared, differing, field counts)."""
        done = [r for r in self.results if not r[2]["aborted"]]
        compared = differing = 0
        self.checked_differing = 0
        counts = {name: 0 for name in CHECK_FIELDS}
        for cycle, engine, fields in done:
            if engine != faulty or cycle > until:
                continue
            partners = [f for c, e, f in done
                        if e != faulty and f["win"] == fields["win"]
                        and abs(c - cycle) < span]
            if not partners:
                continue
            compared += 1
            other = partners[0]
            wrong = [n for n in CHECK_FIELDS if fields[n] != other[n]]
            differing += int(bool(wrong))
            self.checked_differing += int(any(
                n in wrong for n in CHECK_FIELDS[2:]))
            for name in wrong:
                counts[name] += 1
        return compared, differing, counts


class VerdictLog:
    """The checker's verdict on every window that ran a copy on the watched
    engine, and that engine's strikes after each verdict. A verdict is
    numbered by the final result it gives, counted from the mark, so the
    number matches the window count of the retirement. The pipeline after
    the verdict stage is in order, one final result or send-back per
    verdict."""

    STAGES = "gfp"

    def __init__(self, dut, engine):
        self.checker = dut.u_checker
        self.verdict = dut.u_checker.u_verdict
        self.engine = engine
        self.finals = 0
        self.mark = 0
        self.queue = []
        self.events = []
        self.strikes = None
        self.task = cocotb.start_soon(self._watch(dut.clk_i))

    def set_mark(self):
        self.mark = self.finals

    def _strikes(self):
        partners = int(self.verdict.partners_q[self.engine].value)
        lone = int(self.verdict.lone_q[self.engine].value)
        return partners, lone

    def _verdict(self):
        chk = self.checker
        slots = []
        for k in range(3):
            slots.append(dict(
                engine=int(chk.c_slot_engine_q[k].value),
                valid=(int(chk.c_slot_valid_q.value) >> k) & 1,
                reported=(int(chk.c_slot_reported_q.value) >> k) & 1,
                aborted=(int(chk.c_slot_aborted_q.value) >> k) & 1))
        diffs = [int(chk.c_pair_diff_q[p].value) for p in range(3)]
        return dict(win=int(chk.c_win_q.value), slots=slots, diffs=diffs,
                    retired=int(self.verdict.retired_q.value),
                    strikes_pre=self._strikes())

    async def _watch(self, clk):
        chk = self.checker
        while True:
            await RisingEdge(clk)
            if self.queue and self.queue[0].get("post") is None:
                # strike registers load at the edge after the verdict
                self.queue[0]["post"] = self._strikes()
                self.strikes = self.queue[0]["post"]
            if int(chk.final_valid_q.value) or int(chk.requeue_valid_q.value):
                event = self.queue.pop(0) if self.queue else {}
                if int(chk.final_valid_q.value):
                    self.finals += 1
                    event["window"] = self.finals - self.mark
                else:
                    event["window"] = None
                if event.get("own"):
                    self.events.append(event)
            if int(chk.c_valid_q.value):
                event = self._verdict()
                event["own"] = any(s["valid"] and s["engine"] == self.engine
                                   for s in event["slots"])
                self.queue.append(event)

    def stop(self):
        self.task.cancel()

    def differing(self):
        """Short lines for the verdicts after the mark in which the watched
        engine's copy differed from another usable copy: the window, the
        partner or the vote, the stages (g growth, f fusion, p peel) and the
        strikes after the verdict (partners, then lone strikes)."""
        out = []
        first = [0, 0, 1]
        second = [1, 2, 2]
        for ev in self.events:
            if ev["window"] is not None and ev["window"] <= 0:
                continue
            slots = ev["slots"]
            usable = [s["valid"] and s["reported"] and not s["aborted"]
                      and not (ev["retired"] >> s["engine"]) & 1
                      for s in slots]
            own = [k for k, s in enumerate(slots)
                   if s["valid"] and s["engine"] == self.engine]
            if not own:
                continue
            k = own[0]
            if slots[k]["valid"] and slots[k]["reported"] \
                    and slots[k]["aborted"]:
                kind = "lost"
            elif not usable[k]:
                continue
            else:
                against = []
                stages = 0
                for p in range(3):
                    a, b = first[p], second[p]
                    if k not in (a, b) or not (usable[a] and usable[b]):
                        continue
                    if ev["diffs"][p]:
                        other = b if a == k else a
                        against.append(slots[other]["engine"])
                        stages |= ev["diffs"][p]
                if not against:
                    continue
                names = "".join(self.STAGES[s] for s in range(3)
                                if (stages >> s) & 1)
                copies = sum(usable)
                if copies == 3:
                    kind = ("vote lost " if len(against) == 2 else
                            "vote split ") + ",".join(
                                f"E{e}" for e in against) + f" {names}"
                else:
                    kind = f"E{against[0]} {names}"
            post = ev.get("post") or ev["strikes_pre"]
            window = ev["window"] if ev["window"] is not None else "sent back"
            out.append(f"w{window} {kind} -> {strike_text(*post)}")
        return out


def strike_text(partners, lone):
    names = ",".join(f"E{e}" for e in range(ENGINES) if (partners >> e) & 1)
    return f"partners {{{names}}} lone {lone}"


async def poll_errors(bench, seen, every=512):
    """LAST_ERR after every new mismatch count, as a log of the error
    buffers the checker loaded."""
    last = None
    while True:
        await bench.run_cycles(every)
        count = await bench.read("CNT_MISMATCH")
        if count != last:
            last = count
            value = await bench.read("LAST_ERR")
            if (value >> 3) & 1:
                seen.add(value & 0x1FFFF)


def describe_error(value):
    stages = [name for bit, name in enumerate(("growth", "fusion", "peel"))
              if (value >> bit) & 1]
    copies = [(value >> shift) & 0xF for shift in (4, 8, 12)]
    copies = copies[:3 if (value >> 16) & 1 else 2]
    return f"{'+'.join(stages) or 'none'} engines {copies}"


# =============================================================================
# Stuck-bit probe on the engine bench
# =============================================================================

# RAMs below u_engine whose read data the stuck-node runs may hold
PROBE_RAMS = {
    "grow": ["u_grow.u_eval.g_sup_bank[0].u_ram",
             "u_grow.u_eval.g_sup_bank[1].u_ram",
             "u_grow.u_eval.g_visit_bank[0].u_ram",
             "u_grow.u_eval.g_visit_bank[1].u_ram"],
    "fuse": ["u_fuse.g_port[0].u_root", "u_fuse.g_port[0].u_link"],
    "peel": ["u_peel.g_bank[0].u_state"],
}

# RAMs whose stopping bits the fault probe runs with assertions tolerated
ASSERT_RAMS = ["u_fuse.g_port[0].u_link", "u_peel.g_bank[0].u_state"]
PROBE_WINDOWS = int(os.environ.get("SBQ_PROBE_WINDOWS", "4"))


async def engine_reset(bench):
    dut = bench.dut
    bench.drive(dut.rst_ni, 0)
    bench.drive_idle()
    for _ in range(8):
        await bench.tick()
    bench.drive(dut.rst_ni, 1)
    await bench.wait_ready()


@cocotb.test()
async def probe_stuck_bits(dut):
    """The bits of SBQ_PROBE (path:bit:value, separated by commas), each
    held over a few d = 11 windows with the engine reset in between: which
    result fields leave the model. One line per bit goes to SBQ_PROBE_LOG.
    A bit that trips an assertion of the engine ends the simulation, so the
    runner gives every bit its own simulation."""
    import test_engine as eng
    bench, rng = await eng.new_bench(dut, 20)
    rate = float(os.environ.get("SBQ_PROBE_RATE", "0.003"))
    if rate < 0.003:
        # windows of generated experiments at d = 11 and a low rate
        windows = []
        while len(windows) < PROBE_WINDOWS:
            windows += eng.experiment_windows(rng, 11, rate, limit=5000)
        windows = windows[:PROBE_WINDOWS]
    else:
        windows = [eng.synthetic_window(rng, "A", 11, rate)
                   for _ in range(PROBE_WINDOWS)]
    windows = [(desc.replace(w_space=2, w_time=2, limit=5000), defects)
               for desc, defects in windows]
    expected = [eng.decode(desc, defects, D_MAX) for desc, defects in windows]
    for item in os.environ["SBQ_PROBE"].split(","):
        path, bit, value = item.split(":")
        ram = ram_handle(dut, None, path, root=dut.u_engine)
        if int(bit) >= len(ram.rdata_o):
            with open(os.environ["SBQ_PROBE_LOG"], "a") as handle:
                handle.write(json.dumps(dict(
                    path=path, bit=int(bit), value=int(value),
                    width=len(ram.rdata_o), outside=True)) + "\n")
            continue
        stuck = StuckRamBit(ram, int(bit), int(value))
        await stuck.apply()
        fields = set()
        wrong = 0
        for (desc, defects), model in zip(windows, expected):
            try:
                seen, _ = await bench.run_window(desc, defects, rng)
            except eng.Failure as err:
                fields.add(f"no result: {err}")
                wrong += 1
                break
            diff = {n for n in CHECK_FIELDS if seen[n] != getattr(model, n)}
            if seen["backstop"]:
                diff.add("backstop")
            fields |= diff
            wrong += int(bool(diff))
        await stuck.remove()
        await engine_reset(bench)
        line = dict(path=path, bit=int(bit), value=int(value),
                    width=stuck.width, differ=wrong, windows=len(windows),
                    fields=sorted(fields))
        bench.log.info("probe %s", line)
        with open(os.environ["SBQ_PROBE_LOG"], "a") as handle:
            handle.write(json.dumps(line) + "\n")

# =============================================================================
# Stuck-node runs
# =============================================================================

# unit: (RAM instance below u_engine, read-data bit, stuck value), chosen
# from the probe among the bits that change results without tripping an
# assertion; the fusion bit changes the root checksum alone
STUCK_NODES = {
    "grow": ("u_grow.u_eval.g_sup_bank[0].u_ram", 6, 1),
    "grow_rare": ("u_grow.u_eval.g_sup_bank[0].u_ram", 4, 0),
    "fuse": ("u_fuse.g_port[0].u_root", 3, 1),
    "peel": ("u_peel.g_bank[0].u_state", 5, 1),
}


def ram_handle(dut, engine, path, root=None):
    node = dut.g_engine[engine].u_engine if root is None else root
    for part in path.split("."):
        if part.endswith("]"):
            name, index = part[:-1].split("[")
            node = getattr(node, name)[int(index)]
        else:
            node = getattr(node, part)
    return node


class LateRetirement(Exception):
    """Retirement later than 20 windows after the fault, a known issue."""


async def stuck_node_observe(dut, name, salt, node, engine, epochs, obs,
                             tolerance_type=StuckTolerance):
    """d = 11 at the real rate and 0.1 % noise. From the close of epoch 1 a
    read-data bit of one RAM of one engine is held at a fixed value, and the
    bench checks every record against the model, allowing what
    StuckTolerance allows before the retirement. Fills obs as the run goes,
    so a run stopped by a check still shows what it saw."""
    path, bit, value = node
    bench = await new_bench(dut, name, salt)
    obs["seed"] = bench.seed
    bench.sb.allow_mismatch = True
    tolerance = tolerance_type(bench)
    bench.mismatch = tolerance
    retire_bit = 1 << STATUS_BIT["retired"]
    xcfg = XCfg()
    await bench.configure(xcfg)
    await clear_sticky(bench, irq_en=retire_bit)
    log = ResultLog(bench, dut)
    verdicts = VerdictLog(dut, engine)
    errors = set()
    seen = {}
    obs.update(bench=bench, seen=seen, tolerance=tolerance, log=log,
               xcfg=xcfg)
    watcher = watch_retirement(bench, tolerance, seen, counts=("windows",))
    exp = generate(11, epochs * xcfg.period, 0.001, seed=bench.seed)
    bench.send_experiment(exp, xcfg, period=480, gap=0.2)
    while sum(e.kind == "epoch" for e in bench.events) < 2:
        await bench.run_cycles(64)
    stuck = StuckRamBit(ram_handle(dut, engine, path), bit, value)
    await stuck.apply()
    forced_at = bench.cycle
    before = await bench.read("CNT_WINDOWS")
    verdicts.set_mark()
    obs.update(before=before, width=stuck.width, verdicts=verdicts)
    poller = cocotb.start_soon(poll_errors(bench, errors))
    bench.log.info("%s: engine %d %s.rdata_o[%d] of %d bits held at %d from "
                   "cycle %d, after %d windows", name, engine, path, bit,
                   stuck.width, value, forced_at, before)

    await bench.drain()
    poller.cancel()
    await stuck.remove()
    log.stop()
    while "cycle" in seen and "last_err" not in seen:
        await bench.run_cycles(16)
    verdicts.stop()
    watcher.cancel()
    obs["drained"] = True
    retired = await bench.read("ENG_RETIRED")
    obs["retired_end"] = retired

    until = seen.get("cycle", bench.cycle)
    compared, differing, counts = log.compare(engine, until,
                                              xcfg.budget + 64)
    obs.update(compared=compared, differing=differing, counts=counts,
               checked_differing=log.checked_differing)
    bench.log.info("%s: before the retirement %d windows of engine %d ran "
                   "with another copy, %d of them differ (%s)", name,
                   compared, engine, differing, counts)
    bench.log.info("%s: error buffers seen %s", name,
                   sorted(describe_error(v) for v in errors))
    bench.log.info("%s: retirement %s; masks off the model before it: %d "
                   "flagged %s, %d single copy %s", name, seen,
                   len(tolerance.flagged), tolerance.flagged,
                   len(tolerance.single), tolerance.single)
    got = await bench.check_counters()
    obs["counters"] = got
    bench.log.info("%s: windows %d, duplicated %d, voted %d, mismatched %d",
                   name, got["CNT_WINDOWS"], got["CNT_DUPLICATED"],
                   got["CNT_VOTED"], got["CNT_MISMATCH"])
    return obs


async def stuck_node_run(dut, name, salt, unit, engine, epochs,
                         late_known=False):
    """The checker must retire the faulty engine, and no other, within 20
    windows; every record leaves exactly L after its close, and masks agree
    with the model except where StuckTolerance allows it before the
    retirement."""
    path, bit, value = STUCK_NODES[unit]
    override = os.environ.get("SBQ_STUCK_NODE")
    if override:
        # another node for a trial run: path:bit:value
        path, bit, value = override.split(":")
        bit, value = int(bit), int(value)
    obs = await stuck_node_observe(dut, name, salt, (path, bit, value),
                                   engine, epochs, {})
    bench, seen = obs["bench"], obs["seen"]
    before, retired = obs["before"], obs["retired_end"]
    windows = obs["counters"]["CNT_WINDOWS"]

    if not obs["differing"]:
        bench.fail(f"stimulus: {path}.rdata_o[{bit}] held at {value} changed "
                   "no compared result of the engine")
    if retired & ~(1 << engine):
        bench.fail(f"ENG_RETIRED 0x{retired:x}: a healthy engine retired")
    if "cycle" in seen:
        if seen["retired"] != 1 << engine or retired != 1 << engine:
            bench.fail(f"ENG_RETIRED 0x{seen['retired']:x} at the "
                       f"retirement and 0x{retired:x} at the end, expected "
                       f"engine {engine} alone")
        after = seen["windows"] - before
        bench.log.info("%s: engine %d retired in cycle %d, %d windows after "
                       "the fault (LAST_ERR %s)", unit, engine, seen["cycle"],
                       after, describe_error(seen["last_err"]))
        strict = [ec for ec, _, _ in bench.sb.checked
                  if ec.t_close > seen["cycle"]]
        if len(strict) < 2:
            bench.fail(f"only {len(strict)} records closed after the "
                       "retirement")
        late = None
        if after > 20:
            late = (f"engine retired {after} windows after the fault, "
                    "expected at most 20")
    else:
        late = (f"no retirement in the {windows - before} windows after the "
                f"fault (ENG_RETIRED 0x{retired:x})")
    if late:
        if late_known:
            bench.log.error("known issue: %s", late)
            raise LateRetirement(late)
        bench.fail(late)


# =============================================================================
# Fault probe on the top
# =============================================================================

PROBE_SALT = 1


class ProbeTolerance(StuckTolerance):
    """StuckTolerance that also accepts the overflow flag of the copy used,
    before the retirement, in a section that carries the mismatch flag or
    ran on a single copy. The checker may pick the faulty engine's copy for
    such a window, and the section then carries that copy's own flags."""

    def __init__(self, bench):
        super().__init__(bench)
        self.overflow_taken = []

    def __call__(self, item, obs, pred, problems):
        ec = item.ec
        if self.retired_at is None or ec.t_close <= self.retired_at:
            windows = epoch_windows(ec, self.bench.d_max)
            spans = section_spans(windows, ec.run.xcfg.d)
            for n, (first, _) in enumerate(spans):
                if first >= len(obs.beats):
                    break
                flags = (obs.beats[first] >> 33) & 0x3F
                sec = pred.record.sections[n]
                lone = not flags & (FLAG_DUPLICATED | FLAG_VOTED)
                if flags & FLAG_OVERFLOW and not sec.flags & FLAG_OVERFLOW \
                        and (flags & FLAG_MISMATCH or lone):
                    sec.flags |= FLAG_OVERFLOW
                    self.overflow_taken.append(
                        f"{ec.name} {pred.windows[n].name}")
                    # CNT_OVERFLOW counts the released flag
                    self.bench.sb.tally["overflow"] += 1
        super().__call__(item, obs, pred, problems)


def probe_row(obs, engine, failure):
    """One line of the fault probe from the observations of a run."""
    seen = obs.get("seen", {})
    bench = obs.get("bench")
    tolerance = obs.get("tolerance")
    retired = obs.get("retired_end")
    row = dict(seed=obs.get("seed"), width=obs.get("width"),
               drained=bool(obs.get("drained")), failure=failure,
               compared=obs.get("compared"), differing=obs.get("differing"),
               fields=sorted(n for n, c in obs.get("counts", {}).items()
                             if c),
               retired_end=retired, retired_at=seen.get("retired"),
               windows_to_retirement=None, windows_after_fault=None)
    if "cycle" in seen and "windows" in seen:
        row["windows_to_retirement"] = seen["windows"] - obs["before"]
    if obs.get("counters") and "before" in obs:
        row["windows_after_fault"] = (obs["counters"]["CNT_WINDOWS"]
                                      - obs["before"])
    verdicts = obs.get("verdicts")
    if verdicts is not None:
        row["checked_differing"] = obs.get("checked_differing")
        row["verdicts"] = verdicts.differing()
        row["strikes_end"] = (strike_text(*verdicts.strikes)
                              if verdicts.strikes else None)
    healthy = ~(1 << engine)
    row["healthy_retired"] = bool(((retired or 0) | seen.get("retired", 0))
                                  & healthy)
    if tolerance is not None:
        row["flagged"] = list(tolerance.flagged)
        row["single"] = list(tolerance.single)
        row["overflow_taken"] = list(getattr(tolerance, "overflow_taken",
                                             []))
    if bench is not None:
        row["records"] = len(bench.sb.checked)
        row["late"] = bench.sb.tally["late"]
    return row


@cocotb.test()
async def probe_stuck_node(dut):
    """The node of SBQ_PROBE_NODE (path:bit:value) held in engine
    SBQ_PROBE_ENGINE over SBQ_PROBE_EPOCHS epochs, as in the stuck-node
    tests. One JSON line goes to SBQ_PROBE_LOG, also when a check of the
    bench stops the run, and the judgement is left to the caller."""
    path, bit, value = os.environ["SBQ_PROBE_NODE"].split(":")
    # the seed of the run, which a SBQ_SEED of the caller's environment
    # would otherwise override
    os.environ["SBQ_SEED"] = os.environ["SBQ_PROBE_SEED"]
    engine = int(os.environ.get("SBQ_PROBE_ENGINE", "1"))
    epochs = int(os.environ.get("SBQ_PROBE_EPOCHS", "9"))
    obs = {}
    failure = None
    # a run that waits on something that never comes ends here
    limit_ns = (epochs * XCfg().period * 480 + 400_000) * CLOCK_PS // 1000
    try:
        await with_timeout(
            stuck_node_observe(dut, "probe_stuck_node", PROBE_SALT,
                               (path, int(bit), int(value)), engine, epochs,
                               obs, ProbeTolerance), limit_ns, "ns")
    except AssertionError as err:
        failure = brief_failure(str(err))
    except cocotb.triggers.SimTimeoutError:
        failure = f"no end of the run within {limit_ns} ns"
    finally:
        # also written when a failing bench task cancels this test
        bench = obs.get("bench")
        if failure is None and bench is not None and bench.errors:
            failure = brief_failure(bench.errors[0])
        row = probe_row(obs, engine, failure)
        row.update(path=path, bit=int(bit), value=int(value), engine=engine)
        with open(os.environ["SBQ_PROBE_LOG"], "a") as handle:
            handle.write(json.dumps(row) + "\n")


def brief_failure(text):
    """The first lines of a bench failure, without the rerun hint."""
    lines = [line.strip() for line in text.splitlines()
             if line.strip() and not line.strip().startswith("rerun:")]
    return " / ".join(lines[:3])[:600]


# The growth bits below change the result of few windows at 0.1 % noise,
# because one owner-word bank holds a quarter of the vertices. On seed 1001
# the one of test_stuck_grow changed 1 of the 17 windows that engine 1 shared
# with another copy (4 engines), so no second partner mismatch came and
# nothing was retired in the 34 windows after the fault. The fusion checksum
# also differs in every window that the bit changes, so comparing the growth
# signature in place of the step count gives the checker no more
# mismatches.
GROW_LATE = ENGINES in (3, 4, 8)


@cocotb.test(expect_error=LateRetirement if GROW_LATE else ())
async def test_stuck_grow(dut):
    """A support read bit of the growth unit held in one engine."""
    engine = {3: 1, 4: 1, 8: 5}.get(ENGINES, 1)
    await stuck_node_run(dut, "test_stuck_grow", 1, "grow", engine, 9,
                         late_known=GROW_LATE)


@cocotb.test(expect_error=LateRetirement)
async def test_stuck_grow_rare(dut):
    """Another support bit of the growth unit held in engine 1, which also
    changes few windows (1 of 17 on seed 1001, not retired)."""
    await stuck_node_run(dut, "test_stuck_grow_rare", 1, "grow_rare", 1, 9,
                         late_known=True)


@cocotb.test()
async def test_stuck_fuse(dut):
    """A root-table read bit of the fusion unit held in one engine."""
    await stuck_node_run(dut, "test_stuck_fuse", 2, "fuse", 3, 7)


@cocotb.test()
async def test_stuck_peel(dut):
    """A state read bit of the peeling unit held in one engine."""
    await stuck_node_run(dut, "test_stuck_peel", 3, "peel", 2, 7)


# =============================================================================
# Duplicated share
# =============================================================================

@cocotb.test()
async def test_duplicated_share(dut):
    """d = 11 at the real rate and 0.1 % noise over eleven epochs (44
    windows): at least half of the windows run on two or more copies. A
    window run on three copies is counted once, by CNT_DUPLICATED."""
    bench = await new_bench(dut, "test_duplicated_share", 4)
    bench.sb.full_limit = True
    xcfg = XCfg()
    exp = generate(11, 11 * xcfg.period + 3, 0.001, seed=bench.seed)
    await bench.configure(xcfg)
    bench.send_experiment(exp, xcfg, period=480, gap=0.2)
    await bench.drain()
    got = await bench.check_counters()
    windows, duplicated = got["CNT_WINDOWS"], got["CNT_DUPLICATED"]
    bench.log.info("windows %d, duplicated %d (%.1f %%), voted %d", windows,
                   duplicated, 100.0 * duplicated / max(windows, 1),
                   got["CNT_VOTED"])
    if windows < 40:
        bench.fail(f"only {windows} windows, expected at least 40")
    if 2 * duplicated < windows:
        bench.fail(f"{duplicated} of {windows} windows ran duplicated, "
                   "expected at least half")


# =============================================================================
# Copy flags
# =============================================================================

def copy_flag_problems(bench, got):
    """A window run on three copies is flagged both duplicated and voted,
    and CNT_DUPLICATED counts every window run on two or more copies."""
    problems = []
    for ec, sec in ((ec, sec) for ec, rec, _ in bench.sb.checked
                    for sec in rec.sections):
        if sec.flags & FLAG_VOTED and not sec.flags & FLAG_DUPLICATED:
            problems.append(f"{ec.name} basis {'XZ'[sec.basis]} rounds "
                            f"{sec.first}..{sec.last}: voted, not duplicated")
    if got["CNT_DUPLICATED"] < got["CNT_VOTED"]:
        problems.append(f"CNT_DUPLICATED {got['CNT_DUPLICATED']} below "
                        f"CNT_VOTED {got['CNT_VOTED']}")
    return problems


@cocotb.test()
async def test_voted_flags(dut):
    """d = 11 at the real rate and 0.1 % noise over three epochs: every
    voted window also carries the duplicated flag and is counted by
    CNT_DUPLICATED."""
    bench = await new_bench(dut, "test_voted_flags", 6)
    bench.sb.full_limit = True
    xcfg = XCfg()
    exp = generate(11, 3 * xcfg.period + 3, 0.001, seed=bench.seed)
    await bench.configure(xcfg)
    bench.send_experiment(exp, xcfg, period=480, gap=0.2)
    await bench.drain()
    got = await bench.check_counters()
    bench.log.info("windows %d, duplicated %d, voted %d", got["CNT_WINDOWS"],
                   got["CNT_DUPLICATED"], got["CNT_VOTED"])
    if not got["CNT_VOTED"]:
        bench.fail("stimulus: no window ran on three copies")
    problems = copy_flag_problems(bench, got)
    if problems:
        bench.fail("; ".join(problems))


# =============================================================================
# Cycle backstop
# =============================================================================

# A link read bit that keeps a find from ending, so the copy meets its
# backstop (engine bench case backstop_link0_d5)
BACKSTOP_NODE = ("u_fuse.g_port[0].u_link", 0, 1)
BACKSTOP_ENGINE = 1
# bench seed 1008 and 2 % noise, where the first held window, A_0X, meets
# the backstop (other seeds for a trial run through the environment)
BACKSTOP_SALT = int(os.environ.get("SBQ_BACKSTOP_SALT", "8"))
BACKSTOP_RATE = float(os.environ.get("SBQ_BACKSTOP_RATE", "0.02"))


class BackstopHold:
    """Holds the node in one engine from its next dispatch to the result of
    that window. The bit is free at every other time, so the engine's other
    windows are healthy."""

    def __init__(self, bench, dut, engine, node):
        path, bit, value = node
        self.bench = bench
        self.port = dut.g_engine[engine].u_engine
        self.stuck = StuckRamBit(ram_handle(dut, engine, path), bit, value)
        self.layout = Types(Cfg(D_MAX, ENGINES))["result_t"]
        self.held = None
        self.fired = None
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def cycle(self):
        return (int(get_sim_time(unit="ps")) - self.bench.t_start) // CLOCK_PS

    async def _run(self):
        port = self.port
        while not int(port.idle_o.value):
            await ValueChange(port.idle_o)
        while int(port.idle_o.value):
            await ValueChange(port.idle_o)
        await self.stuck.apply()
        start = self.cycle()
        while not int(port.result_valid_o.value):
            await ValueChange(port.result_valid_o)
        fields = self.layout.unpack(port.result_o.value.to_unsigned())
        await self.stuck.remove()
        self.bench.log.info(
            "engine %d held from cycle %d to its result in cycle %d: win %d "
            "backstop %d aborted %d", BACKSTOP_ENGINE, start, self.cycle(),
            fields["win"], fields["backstop"], fields["aborted"])
        self.held = (start, self.cycle(), fields)
        if fields["backstop"]:
            self.fired = (self.cycle(), fields)


class FinalLog:
    """Every final result of the checker, with its cycle."""

    def __init__(self, bench, dut):
        self.bench = bench
        self.dut = dut
        self.layout = Types(Cfg(D_MAX, ENGINES))["final_t"]
        self.finals = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.final_valid.value):
                cycle = (int(get_sim_time(unit="ps")) - self.bench.t_start
                         ) // CLOCK_PS
                self.finals.append((cycle, self.layout.unpack(
                    dut.final_result.value.to_unsigned())))

    def stop(self):
        self.task.cancel()


async def backstop_run(dut, name, salt, sole):
    """d = 5 at the scaled rate and 2 % noise. A link read bit of engine 1
    is held at 1 over the first window that the engine takes after the
    first epoch closes, which meets the cycle backstop. With sole set, only
    engine 1 is enabled until that window is dispatched, so it runs on one
    copy."""
    bench = await new_bench(dut, name, salt)
    bench.sb.allow_lost = True
    bench.sb.allow_not_decoded = sole
    d = 5
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)
    await clear_sticky(bench)
    if sole:
        await bench.write("ENG_EN", 1 << BACKSTOP_ENGINE)
    log = ResultLog(bench, dut)
    finals = FinalLog(bench, dut)
    node = BACKSTOP_NODE
    override = os.environ.get("SBQ_BACKSTOP_NODE")
    if override:
        # another node for a trial run: path:bit:value
        path, bit, value = override.split(":")
        node = (path, int(bit), int(value))
    hold = BackstopHold(bench, dut, BACKSTOP_ENGINE, node)
    exp = generate(d, 6 * xcfg.period, BACKSTOP_RATE, seed=bench.seed)
    bench.send_experiment(exp, xcfg)
    while sum(e.kind == "epoch" for e in bench.events) < 1:
        await bench.run_cycles(16)
    hold.start()
    if sole:
        port = dut.g_engine[BACKSTOP_ENGINE].u_engine
        while not hold.held and int(port.idle_o.value):
            await bench.run_cycles(1)
        await bench.write("ENG_EN", (1 << ENGINES) - 1)
    await bench.drain()
    log.stop()
    finals.stop()

    if hold.fired is None:
        bench.fail(f"stimulus: the held window of engine {BACKSTOP_ENGINE} "
                   f"did not meet the backstop ({hold.held})")
    cycle, lost = hold.fired
    if not lost["aborted"]:
        bench.fail("backstop result without the aborted bit")
    others = [(c, e) for c, e, f in log.results
              if f["backstop"] and (e != BACKSTOP_ENGINE or c != cycle)]
    if others:
        bench.fail(f"backstop results other than the held one: {others}")

    # the final result of the lost copy's window
    after = [f for c, f in finals.finals
             if c >= cycle and f["info"]["win"] == lost["win"]
             and f["info"]["copies"] >> BACKSTOP_ENGINE & 1]
    if not after:
        bench.fail(f"no final result of window entry {lost['win']} after "
                   f"the backstop in cycle {cycle}")
    final = after[0]
    masks = ("data_mask", "cross_lo", "cross_hi")
    partners = [f for c, e, f in log.results
                if e != BACKSTOP_ENGINE and f["win"] == lost["win"]
                and not f["aborted"] and abs(c - cycle) < xcfg.budget + 64
                and final["info"]["copies"] >> e & 1]
    bench.log.info("lost copy masks %s, final masks %s, final flags %s, "
                   "%d clean partners", [hex(lost[m]) for m in masks],
                   [hex(final[m]) for m in masks], final["flags"],
                   len(partners))
    if partners:
        if all(final[m] == lost[m] for m in masks):
            bench.fail("stimulus: the clean copy has the lost copy's masks")
        if any(final[m] != partners[0][m] for m in masks):
            bench.fail("final masks differ from the clean partner's")
        if final["flags"]["not_decoded"] or final["flags"]["duplicated"] \
                and len(partners) < 2:
            bench.fail(f"flags {final['flags']} with one clean copy")
    elif not final["flags"]["not_decoded"] or any(final[m] for m in masks):
        bench.fail(f"lone lost copy: flags {final['flags']}, masks "
                   f"{[hex(final[m]) for m in masks]}")

    status = await bench.read("STATUS")
    backstop = 1 << STATUS_BIT["backstop"]
    if not status & backstop:
        bench.fail(f"STATUS 0x{status:x} without the backstop bit")

    # the counter check fails on a set backstop bit, so it is cleared first
    await bench.write("STATUS", backstop)
    await bench.check_counters()
    return bench, partners


@cocotb.test()
async def test_backstop_copy(dut):
    """The copy of engine 1 that meets the backstop has a clean partner:
    STATUS.backstop is set, the window takes the partner's masks without
    the duplicated flag, and every record matches the model and leaves
    exactly L after its close."""
    bench, partners = await backstop_run(dut, "test_backstop_copy",
                                         BACKSTOP_SALT, sole=False)
    if not partners:
        bench.fail("stimulus: the held window ran on one copy")


@cocotb.test()
async def test_backstop_sole_copy(dut):
    """The copy of engine 1 that meets the backstop is the only one of its
    window: the window is released not decoded with empty masks, the B
    windows that take its crossing masks follow the model with empty ones,
    and no other window is released not decoded by itself."""
    bench, partners = await backstop_run(dut, "test_backstop_sole_copy",
                                         BACKSTOP_SALT, sole=True)
    if partners:
        bench.fail("stimulus: the held window ran on more than one copy")
    lost = [case.name for _, _, pred in bench.sb.checked
            for case in pred.windows if case.not_decoded]
    bench.log.info("sections not decoded by themselves: %s", lost)
    if len(lost) != 1:
        bench.fail(f"{len(lost)} sections not decoded by themselves, "
                   f"expected the held window alone: {lost}")


# =============================================================================
# Builds
# =============================================================================

# Tests that fail on the current RTL, with their known issues
KNOWN_ISSUES = {
    "test_stuck_fuse": "the held root-table bit is now a bit of a root's "
    "height, which only the step count reads, and no compared value holds "
    "the step count, so the faulted engine is never mismatched or retired",
}

BUILDS = TopBuilds("test_top_stuck", {
    # The held node can fire its own engine's assertions, which must not
    # stop the run (index of the faulted engine per test).
    "default": (11, 4, ["test_stuck_grow", "test_stuck_grow_rare",
                        "test_stuck_fuse", "test_stuck_peel",
                        "test_duplicated_share"], None,
                {"test_stuck_grow": 1, "test_stuck_grow_rare": 1,
                 "test_stuck_fuse": 3, "test_stuck_peel": 2}),
    # stuck growth node at three and eight engines, in make soak-top
    "e3": (11, 3, ["test_stuck_grow"], []),
    "e8": (11, 8, ["test_stuck_grow", "test_voted_flags"], []),
}, known=KNOWN_ISSUES)

globals().update(BUILDS.pytest_functions())


PROBE_TOTAL = os.environ.get("SBQ_PROBE_ALL")


@pytest.mark.skipif(not PROBE_TOTAL,
                    reason="selection of the stuck bits, outside CI (make "
                    "soak-top)")
def test_stuck_bit_probe():
    """Every read-data bit of the candidate RAMs held at 0 and at 1 in turn
    on the engine bench, each in its own simulation."""
    import test_engine as eng
    sources = [str(FORCE_VLT)] + eng.engine_sources()
    build = "topv2_engine_probe"
    log = sbq_runner.build_dir(build) / "probe.jsonl"
    widths = {}
    rows = []
    units = os.environ.get("SBQ_PROBE_UNITS", ",".join(PROBE_RAMS))
    for unit, paths in PROBE_RAMS.items():
        if unit not in units.split(","):
            continue
        for path in paths:
            bit = 0
            while bit < widths.get(path, 64):
                for value in (0, 1):
                    if log.exists():
                        log.unlink()
                    env = {"SBQ_DMAX": "11", "SBQ_ENGINES": "4",
                           "SBQ_SEED": "1", "SBQ_PROBE_LOG": str(log),
                           "SBQ_PROBE": f"{path}:{bit}:{value}"}
                    try:
                        sbq_runner.run(
                            "sbq_engine_tb", sources, "test_top_stuck", build,
                            parameters={"DMax": 11, "NumEngines": 4},
                            testcase=["probe_stuck_bits"], seed=1,
                            extra_env=env)
                    except (SystemExit, RuntimeError):
                        pass
                    if log.exists():
                        row = json.loads(log.read_text().splitlines()[0])
                        widths[path] = row["width"]
                        if row.get("outside"):
                            break
                    else:
                        row = dict(path=path, bit=bit, value=value,
                                   fields=["simulation stopped, an "
                                           "assertion or a crash"])
                    rows.append(row)
                    print(f"probe {unit} {path}[{bit}]={value}: "
                          f"{row.get('differ', '-')} of "
                          f"{row.get('windows', '-')} "
                          f"windows differ {row['fields']}", flush=True)
                bit += 1
    for unit, (path, bit, value) in STUCK_NODES.items():
        row = [r for r in rows if (r["path"], r["bit"], r["value"])
               == (path, bit, value)]
        assert row and row[0].get("differ"), \
            f"{unit}: {path}.rdata_o[{bit}] held at {value} changed nothing"


# =============================================================================
# Fault probe (make soak-top)
# =============================================================================

# Growth-unit nodes held by the fault probe, with the fusion and peeling
# nodes of the stuck-node tests: (label, RAM instance below u_engine,
# read-data bit, held value)
PROBE_NODES = [
    ("space support", "u_grow.u_eval.g_sup_bank[0].u_ram", 6, 1),
    ("space support", "u_grow.u_eval.g_sup_bank[0].u_ram", 4, 0),
    ("space support", "u_grow.u_eval.g_sup_bank[1].u_ram", 1, 1),
    ("time support", "u_grow.u_eval.g_sup_bank[2].u_ram", 8, 0),
    ("time support", "u_grow.u_eval.g_sup_bank[3].u_ram", 9, 1),
    ("visited", "u_grow.u_eval.g_visit_bank[0].u_ram", 0, 0),
    ("visited", "u_grow.u_eval.g_visit_bank[2].u_ram", 0, 0),
    ("visited", "u_grow.u_eval.g_visit_bank[1].u_ram", 0, 1),
    ("frontier", "u_grow.u_front.g_front[0].u_ram", 0, 1),
    ("frontier", "u_grow.u_front.g_front[1].u_ram", 4, 0),
    ("frontier", "u_grow.u_front.g_front[0].u_ram", 17, 0),
    ("fusion root", *STUCK_NODES["fuse"]),
    ("peel state", *STUCK_NODES["peel"]),
]
PROBE_ENGINE = 1
PROBE_EPOCHS = 9
RETIRE_WINDOWS = 20
# Verilator 5.052 applies $assertoff and $assertcontrol to the whole model
# whatever scope they name, so the assertions of one engine cannot be turned
# off alone. A run that the faulty engine's assertions stop is repeated with
# a high error limit instead, and any failure outside that engine fails it.
ERROR_LIMIT = "+verilator+error+limit+1000000"
ASSERT_FAILED = re.compile(r"Assertion failed in (\S+)")
ASSERT_SHORT = re.compile(r"(\w+\.sv:\d+): Assertion failed in \S*?([\w]+):? ")


def short_assert(line):
    """File, line and name of an assertion failure message."""
    found = ASSERT_SHORT.search(line)
    return f"{found.group(1)} {found.group(2)}" if found else line


def int_list(name, default):
    return [int(x) for x in os.environ.get(name, default).split(",") if x]


def simulate(toplevel, sources, build, testcase, folder, env, parameters,
             seed=1, plusargs=(), results_xml=None):
    """One simulation of a bench, compiled once per build, in its own
    folder. Returns the text of its log."""
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "sim.log"
    try:
        sbq_runner.run(
            toplevel, sources, "test_top_stuck", build,
            parameters=parameters,
            testcase=[testcase] if isinstance(testcase, str) else testcase,
            seed=seed, extra_env=env, test_dir=folder, plusargs=plusargs,
            log_file=log, results_xml=results_xml)
    except (SystemExit, RuntimeError, OSError) as err:
        with open(log, "a") as handle:
            handle.write(f"\nrunner: {err!r}\n")
    return log.read_text(errors="replace") if log.exists() else ""


def run_parallel(jobs, work):
    """work(job) for every job on SBQ_PROBE_JOBS threads (two by default);
    each thread waits on its own simulator process."""
    results = [None] * len(jobs)
    lock = threading.Lock()
    todo = list(enumerate(jobs))

    def worker():
        while True:
            with lock:
                if not todo:
                    return
                index, job = todo.pop(0)
            results[index] = work(job)

    threads = [threading.Thread(target=worker) for _ in
               range(int(os.environ.get("SBQ_PROBE_JOBS", "2")))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return results


def first_lines(text, pattern, count=2):
    return [line.strip() for line in text.splitlines()
            if re.search(pattern, line)][:count]


def engine_sweep(folder, rams):
    """Engine bench, d = 11: every read-data bit of the RAMs held at 0 and
    at 1, each in its own simulation. Returns one row per bit and value;
    a row of a simulation that stopped carries its first error line."""
    import test_engine as eng
    build = "topv2_engine_probe"
    params = {"DMax": 11, "NumEngines": 4}
    sources = [str(FORCE_VLT)] + eng.engine_sources()

    def work(job):
        path, bit, value = job
        tag = f"{path}.{bit}.{value}".replace("[", "_").replace("]", "_")
        run = folder / "engine" / tag
        log = run / "probe.jsonl"
        if log.exists():
            log.unlink()
        env = {"SBQ_DMAX": "11", "SBQ_ENGINES": "4", "SBQ_SEED": "1",
               "SBQ_PROBE_LOG": str(log), "SBQ_PROBE": f"{path}:{bit}:{value}"}
        text = simulate("sbq_engine_tb", sources, build, "probe_stuck_bits",
                        run, env, params)
        if log.exists():
            return json.loads(log.read_text().splitlines()[0])
        return dict(path=path, bit=bit, value=value, stopped=True,
                    error=first_lines(text, r"%Error|Assertion", 1))

    rows = []
    for path in rams:
        # a bit past the word returns the width without running a window
        width = work((path, 1 << 10, 0)).get("width")
        if width is None:
            raise AssertionError(f"{path}: no width from the engine bench")
        found = run_parallel([(path, b, v) for b in range(width)
                              for v in (0, 1)], work)
        for row in found:
            state = "stops" if row.get("stopped") else (
                f"{row.get('differ')} of {row.get('windows')} windows differ "
                f"{row.get('fields')}")
            print(f"engine bench {path}[{row['bit']}]={row['value']}: "
                  f"{state} {row.get('error', '')}", flush=True)
        rows += found
    return rows


def top_probe_run(job, folder, build, params):
    """One node on one seed at the top. A run that an assertion of the
    faulty engine stops is reported and run again with assertion failures
    no longer stopping the simulation. Returns the rows of the runs."""
    label, path, bit, value, seed, tolerated = job
    tag = (f"{path}.{bit}.{value}.s{seed}{'.t' if tolerated else ''}"
           .replace("[", "_").replace("]", "_"))
    run = folder / "top" / tag
    log = run / "probe.jsonl"
    if log.exists():
        log.unlink()
    env = {"SBQ_DMAX": "11", "SBQ_ENGINES": "4",
           "SBQ_PROBE_SEED": str(seed), "SBQ_BUILD": "probe",
           "SBQ_PROBE_LOG": str(log),
           "SBQ_PROBE_NODE": f"{path}:{bit}:{value}",
           "SBQ_PROBE_ENGINE": str(PROBE_ENGINE),
           "SBQ_PROBE_EPOCHS": str(PROBE_EPOCHS)}
    text = simulate("sbq_top", top_sources(), build, "probe_stuck_node", run,
                    env, params, seed=seed,
                    plusargs=[ERROR_LIMIT] if tolerated else [])
    scopes = ASSERT_FAILED.findall(text)
    own = f"g_engine[{PROBE_ENGINE}]"
    base = dict(label=label, path=path, bit=bit, value=value,
                seed=1000 * seed + PROBE_SALT, tolerated=tolerated,
                own_assertions=sum(own in sc for sc in scopes),
                other_assertions=[sc for sc in scopes if own not in sc])
    if log.exists():
        # the row of a run cut short by the simulator is written as well
        row = json.loads(log.read_text().splitlines()[0])
        row.update(base)
    else:
        row = dict(base, failure="simulation ended without a result: "
                   + " ".join(first_lines(text, r"%Error|Error", 2)))
    if scopes and not tolerated:
        if base["other_assertions"]:
            row["failure"] = (f"assertion in {base['other_assertions'][0]}: "
                              + (row.get("failure") or ""))
        else:
            row["stopped"] = short_assert(
                first_lines(text, "Assertion failed", 1)[0])
    brief = {k: row.get(k) for k in ("windows_to_retirement", "differing",
                                     "healthy_retired", "records", "stopped",
                                     "failure")}
    print(f"probe {label} {path}[{bit}]={value} seed {seed}"
          f"{' (assertions tolerated)' if tolerated else ''}: {brief}",
          flush=True)
    if row.get("stopped"):
        return [row] + top_probe_run(job[:5] + (True,), folder, build,
                                     params)
    return [row]


def result_changed(row):
    return bool(row.get("differing") or row.get("flagged")
                or row.get("single") or row.get("overflow_taken")
                or row.get("retired_end"))


def judge(row):
    """Problems of one probe run, empty when it passes."""
    problems = []
    if row.get("stopped"):
        return problems
    if row.get("failure"):
        problems.append(row["failure"])
    elif not row.get("drained"):
        problems.append("run ended without draining")
    if row.get("healthy_retired"):
        problems.append(f"healthy engine retired (ENG_RETIRED "
                        f"{row.get('retired_end')})")
    if row.get("late"):
        problems.append(f"{row['late']} records late")
    if row.get("other_assertions"):
        problems.append("assertion of another engine: "
                        + row["other_assertions"][0])
    changed = result_changed(row)
    after = row.get("windows_to_retirement")
    if changed and (after is None or after > RETIRE_WINDOWS):
        problems.append(f"retired {after} windows after the fault" if after
                        is not None else "changed results, never retired")
    return problems


def probe_table(rows):
    lines = ["| node | value held | seed | windows to retirement | "
             "healthy retired | records on time | note |",
             "|---|---|---|---|---|---|---|"]
    for row in rows:
        changed = result_changed(row)
        if row.get("stopped"):
            lines.append(
                f"| {row['label']} {row['path']}.rdata_o[{row['bit']}] | "
                f"{row['value']} | {row['seed']} | stopped by an assertion "
                "of the faulty engine | - | - | run again with assertion "
                f"failures not stopping: {row['stopped']} |")
            continue
        if row.get("windows_to_retirement") is not None:
            retire = str(row["windows_to_retirement"])
        elif not changed and row.get("drained"):
            retire = "no compared value changed"
        else:
            retire = "not retired"
        # a failure after the drain (counters, status) leaves the records
        # checked
        on_time = ("yes" if row.get("drained") and not row.get("late")
                   else "no")
        notes = []
        if row.get("tolerated"):
            notes.append(f"assertions tolerated, {row['own_assertions']} "
                         "in the faulty engine")
        if row.get("overflow_taken"):
            notes.append(f"overflow flag of the used copy in "
                         f"{len(row['overflow_taken'])} sections")
        notes += judge(row)
        lines.append(
            f"| {row['label']} {row['path']}.rdata_o[{row['bit']}] | "
            f"{row['value']} | {row.get('seed')} | {retire} | "
            f"{'yes' if row.get('healthy_retired') else 'no'} | {on_time} | "
            f"{'; '.join(notes)} |")

    # differing windows of the runs over the limit or never retired
    slow = [row for row in rows if not row.get("stopped")
            and result_changed(row)
            and (row.get("windows_to_retirement") is None
                 or row["windows_to_retirement"] > RETIRE_WINDOWS)]
    if slow:
        lines += ["", "Runs over the limit: windows (counted from the "
                  "fault) in which the faulty engine's compared value "
                  "differed, with its partner or vote, the stages (g, f, "
                  "p) and the strikes after the verdict.", "",
                  "| node | value held | seed | compared windows differing "
                  "| verdicts | strikes at the end |",
                  "|---|---|---|---|---|---|"]
        for row in slow:
            retired = row.get("windows_to_retirement")
            end = (f"retired at w{retired}" if retired is not None
                   else row.get("strikes_end") or "-")
            lines.append(
                f"| {row['label']} {row['path']}.rdata_o[{row['bit']}] | "
                f"{row['value']} | {row.get('seed')} | "
                f"{row.get('checked_differing')} of {row.get('compared')} | "
                f"{'; '.join(row.get('verdicts') or []) or 'none'} | "
                f"{end} |")
    return "\n".join(lines)


@pytest.mark.skipif(not PROBE_TOTAL,
                    reason="fault probe on the top, outside CI (make "
                    "soak-top)")
@pytest.mark.shared_build(build=sbq_runner.top_build(11, 4), d_max=11,
                          tests=["probe_stuck_node"])
def test_fault_probe():
    """Growth, fusion and peeling nodes held in engine 1 of four at d = 11
    and 0.1 % noise, each on three seeds, and the link and peel-state bits
    that stop the engine bench, with assertion failures no longer stopping
    the run. Writes build/stuck_probe.md and fails on any problem."""
    folder = sbq_runner.BUILD / "stuck_probe"
    folder.mkdir(parents=True, exist_ok=True)
    jobs = []
    seeds = int_list("SBQ_PROBE_SEEDS", "1,2,3")
    picked = int_list("SBQ_PROBE_NODES",
                        ",".join(str(n) for n in range(len(PROBE_NODES))))
    for label, path, bit, value in (PROBE_NODES[n] for n in picked):
        jobs += [(label, path, bit, value, seed, False) for seed in seeds]
    # single nodes named as path:bit:value, run with assertion failures not
    # stopping when their RAM is one that stops the engine bench
    for item in os.environ.get("SBQ_PROBE_EXTRA", "").split(","):
        if not item:
            continue
        path, bit, value = item.split(":")
        label = ("link" if "link" in path else "peel state" if "state" in
                 path else "node")
        jobs += [(label, path, int(bit), int(value), seed,
                  path in ASSERT_RAMS)
                 for seed in int_list("SBQ_PROBE_STOP_SEEDS", "1")]
    if os.environ.get("SBQ_PROBE_STOPS", "1") == "1":
        saved = folder / "engine_sweep.jsonl"
        if os.environ.get("SBQ_PROBE_REUSE_SWEEP") and saved.exists():
            # the sweep of an earlier probe on the same sources
            sweep = [json.loads(line) for line in saved.read_text()
                     .splitlines()]
        else:
            sweep = engine_sweep(folder, ASSERT_RAMS)
            with open(saved, "w") as handle:
                for row in sweep:
                    handle.write(json.dumps(row) + "\n")
        for row in (r for r in sweep if r.get("stopped")):
            path, bit, value = row["path"], row["bit"], row["value"]
            label = "link" if "link" in path else "peel state"
            jobs += [(label, path, bit, value, seed, True)
                     for seed in int_list("SBQ_PROBE_STOP_SEEDS", "1")]
    build = sbq_runner.top_build(11, 4)
    params = {"DMax": 11, "NumEngines": 4}
    sbq_runner.compile_bench("sbq_top", top_sources(), build, params)

    rows = [row for found in run_parallel(
        jobs, lambda job: top_probe_run(job, folder, build, params))
        for row in found]
    with open(sbq_runner.BUILD / "stuck_probe.jsonl", "w") as handle:
        for row in rows:
            handle.write(json.dumps(row) + "\n")
    table = probe_table(rows)
    (sbq_runner.BUILD / "stuck_probe.md").write_text(table + "\n")
    print(table, flush=True)
    bad = [f"{r['path']}[{r['bit']}]={r['value']} seed {r.get('seed')}: "
           + "; ".join(judge(r)) for r in rows if judge(r)]
    assert not bad, "\n".join(bad)


def backstop_problems(text, engine):
    """Assertion failures other than those of the held engine and the top's
    check that no backstop fires, which the held bit provokes."""
    own = f"g_engine[{engine}]"
    return [scope for scope in ASSERT_FAILED.findall(text)
            if own not in scope and not scope.rstrip(":").endswith(
                "a_no_backstop")]


BACKSTOP_TESTS = ["test_backstop_copy", "test_backstop_sole_copy"]


@pytest.mark.shared_build(build=sbq_runner.top_build(5, 4), d_max=5,
                          tests=BACKSTOP_TESTS)
def test_top_backstop_dmax5():
    """The backstop tests on the D_MAX 5 build, with the error limit raised
    so that the held engine's assertions do not stop the run."""
    build = sbq_runner.top_build(5, 4)
    folder = sbq_runner.build_dir(build) / "runs" / "test_top_backstop_dmax5"
    results = folder / "results.xml"
    if results.exists():
        results.unlink()
    text = simulate("sbq_top", top_sources(), build, BACKSTOP_TESTS, folder,
                    {"SBQ_DMAX": "5", "SBQ_ENGINES": "4",
                     "SBQ_SEED": "1", "SBQ_BUILD": "backstop"},
                    {"DMax": 5, "NumEngines": 4}, plusargs=[ERROR_LIMIT],
                    results_xml=str(results))
    outcomes = cocotb_outcomes(results)
    failed = [t for t in BACKSTOP_TESTS if not outcomes.get(t)]
    assert not failed, \
        f"backstop tests failed or not run: {failed}, see {folder / 'sim.log'}"
    others = backstop_problems(text, BACKSTOP_ENGINE)
    assert not others, f"assertions outside engine {BACKSTOP_ENGINE}: " \
        + ", ".join(sorted(set(others))[:5])
