# =============================================================================
# test_engine.py : decoding engine testbench against the reference model
# =============================================================================

import json
import os
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_runner  # noqa: E402
from model.checker import InvariantError, check_corrections  # noqa: E402
from model.constants import (  # noqa: E402
    ABORT_CYCLES, BASIS_X, BASIS_Z, COST_FINISH, COST_FUSE_PASS,
    COST_GROW_PASS, COST_LOAD, COST_START, DISPATCH_SLACK, SCRUB_DIVISOR,
    STEP_COSTS, Cfg, read_localparams)
from model.geometry import Geometry  # noqa: E402
from model.noise import NoiseGenerator, detection_layers  # noqa: E402
from model.structs import Types  # noqa: E402
from model.unionfind import Correction, Descriptor, decode  # noqa: E402
from model.windows import (  # noqa: E402
    decode_all, descriptor_a, descriptor_b, descriptor_f, plan)

D_MAX = int(os.environ.get("SBQ_DMAX", "11"))
NUM_ENGINES = int(os.environ.get("SBQ_ENGINES", "4"))
SEED = int(os.environ.get("SBQ_SEED", "1"))
WINDOWS = int(os.environ.get("SBQ_WINDOWS", "20"))
SOAK_WINDOWS = int(os.environ.get("SBQ_SOAK_WINDOWS", "12"))
CFG = Cfg(D_MAX, NUM_ENGINES)
TYPES = Types(CFG)
SCRUB_MAX = (CFG.LAYERS_MAX + 1) * CFG.VPL + 64
RESULT_FIELDS = ("overflow", "steps", "grow_sig", "fuse_check", "peel_sig",
                 "data_mask", "cross_lo", "cross_hi")
CLOCK_NS = 2


# =============================================================================
# Stimulus
# =============================================================================

def distances():
    return [d for d in (3, 5, 7, 9, 11, 13, 15, 17) if d <= D_MAX]


def random_defects(rng, geo, layers, rate):
    return [(t, p) for t in range(layers) for p in geo.plaq_p
            if rng.random() < rate]


def random_mask(rng, geo, rate):
    return sum(1 << p for p in geo.plaq_p if rng.random() < rate)


def synthetic_window(rng, kind, d, rate, limit=65535):
    """A window of one kind with independent random defects."""
    basis = int(rng.integers(2))
    init = int(rng.integers(2))
    geo = Geometry(d, D_MAX, basis)
    if rng.random() < 0.6:
        c = u = d
    else:
        c, u = (int(x) for x in rng.integers(1, d + 1, size=2))
    weights = dict(w_space=int(rng.choice([2, 2, 1, 3, 15])),
                   w_time=int(rng.choice([2, 2, 1, 4, 15])), limit=limit)
    if kind == "A":
        desc = descriptor_a(d, basis, 1, c, u, init, **weights)
    elif kind == "A0":
        desc = descriptor_a(d, basis, 0, c, u, init, **weights)
    elif kind == "B":
        desc = descriptor_b(d, basis, u, **weights).replace(
            art_lo=random_mask(rng, geo, 2 * rate),
            art_hi=random_mask(rng, geo, 2 * rate))
    else:
        alone = rng.random() < 0.3
        n = int(rng.integers(1, (c + u if alone else c + 2 * u) + 1))
        upper_open = kind == "F" and rng.random() < 0.5
        desc = descriptor_f(d, basis, n, alone, upper_open, init, **weights)
        if not alone:
            desc = desc.replace(art_lo=random_mask(rng, geo, 2 * rate))
    desc = desc.replace(win=int(rng.integers(CFG.WIN_ENTRIES)))
    return desc, random_defects(rng, geo, desc.layers, rate)


def experiment_windows(rng, d, rate, limit=65535):
    """Every window of one generated experiment, A results feeding B and F."""
    init, readout = (int(x) for x in rng.integers(2, size=2))
    gen = NoiseGenerator(d, rate, seed=int(rng.integers(1 << 30)))
    rounds = int(rng.integers(1, 5 * d + 2))
    exp = gen.experiment(rounds, init_basis=init, readout_basis=readout)
    layers = detection_layers(d, exp.packets, init, readout, D_MAX)
    windows = decode_all(plan(d, d, d, rounds, init, readout, limit=limit),
                         layers, D_MAX)
    return [(w.desc.replace(win=int(rng.integers(CFG.WIN_ENTRIES))), w.defects)
            for w in windows]


def least_limit(desc, defects):
    return (COST_START + COST_LOAD * desc.entries(defects) + COST_FINISH
            + DISPATCH_SLACK)


def describe(desc):
    return {k: v for k, v in vars(desc).items()}


# =============================================================================
# Bench
# =============================================================================

class Failure(Exception):
    pass


class EngineBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.cycle = 0
        self.failures = []
        self.measure = []
        self.dispatch_t = TYPES["dispatch_t"]
        self.defect_t = TYPES["defect_t"]
        self.result_t = TYPES["result_t"]
        self.corr_t = TYPES["correction_t"]
        self.pending = []
        self.idle_waits = []
        self.log = dut._log

    # clock and reset
    async def start(self):
        dut = self.dut
        for sig in (dut.dispatch_valid_i, dut.dispatch_i, dut.defect_valid_i,
                    dut.defect_i, dut.slab_valid_i, dut.slab_i, dut.abort_i,
                    dut.rst_ni):
            sig.value = 0
        await sbq_runner.pre_reset(dut)
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)
        for _ in range(8):
            await self.tick()
        self.drive(dut.rst_ni, 1)
        await self.wait_ready()

    def drive_idle(self):
        dut = self.dut
        for sig in (dut.dispatch_valid_i, dut.dispatch_i, dut.defect_valid_i,
                    dut.defect_i, dut.slab_valid_i, dut.slab_i, dut.abort_i):
            self.drive(sig, 0)

    def drive(self, sig, value):
        self.pending.append((sig, value))

    async def tick(self):
        """One cycle: pending inputs are applied at the falling edge, and the
        sample taken in ReadOnly is what the next rising edge sees."""
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        for sig, value in self.pending:
            sig.value = value
        self.pending = []
        await ReadOnly()

    async def wait_ready(self, bound=None):
        """Cycles until ready_o and idle_o, with no output meanwhile."""
        bound = SCRUB_MAX if bound is None else bound
        for waited in range(bound):
            await self.tick()
            if int(self.dut.ready_o.value) and int(self.dut.idle_o.value):
                return waited
            self.check_quiet("while not ready")
        raise Failure(f"ready_o not seen within {bound} cycles")

    def check_quiet(self, where):
        dut = self.dut
        if int(dut.result_valid_o.value) or int(dut.corr_valid_o.value):
            raise Failure(f"result or correction {where} (cycle {self.cycle})")

    # window
    def dispatch_word(self, desc):
        return self.dispatch_t.pack({
            "win": desc.win, "basis": desc.basis, "kind": desc.kind,
            "d": desc.d, "w_space": desc.w_space, "w_time": desc.w_time,
            "layers": desc.layers, "lower_open": desc.lower_open,
            "upper_open": desc.upper_open, "space_lo": desc.space_lo,
            "space_hi": desc.space_hi, "time_lo": desc.time_lo,
            "time_hi": desc.time_hi, "cross_lo_en": desc.cross_lo_en,
            "cross_lo_layer": desc.cross_lo_layer,
            "cross_hi_en": desc.cross_hi_en,
            "cross_hi_layer": desc.cross_hi_layer, "art_lo": desc.art_lo,
            "art_hi": desc.art_hi, "limit": desc.limit})

    def defect_beats(self, defects):
        beats = []
        for t, p in defects:
            i, jh = divmod(p, CFG.HALF)
            beats.append(self.defect_t.pack(
                {"last": 0, "layer": t, "plaq": {"i": i, "jh": jh}}))
        beats.append(self.defect_t.pack({"last": 1}))
        return beats

    async def run_window(self, desc, defects, rng, gap=0.0, abort_at=None,
                         abort_after_stream=None, reset_at=None,
                         reset_after_stream=None, settle=8):
        """Dispatch one window, stream its defects and collect the result.

        abort_at and reset_at count cycles from the dispatch cycle, and the
        *_after_stream ones from the transfer of the last beat. Returns the
        result fields (with cycles from dispatch, and abort_cycle when an
        abort was sent) and the corrections, or None after a reset."""
        dut = self.dut
        for waited in range(SCRUB_MAX):
            if int(dut.idle_o.value) and int(dut.ready_o.value):
                break
            await self.tick()
            self.check_quiet("before dispatch")
        else:
            raise Failure("engine never idle")
        self.idle_waits.append(waited)

        self.drive(dut.dispatch_valid_i, 1)
        self.drive(dut.dispatch_i, self.dispatch_word(desc))
        await self.tick()
        if not int(dut.idle_o.value):
            raise Failure("idle_o low in the dispatch cycle")
        self.check_quiet("in the dispatch cycle")
        start = self.cycle
        self.drive(dut.dispatch_valid_i, 0)

        beats = self.defect_beats(defects)
        index = 0
        offered = False
        stream_done = None
        abort_cycle = None
        result = None
        result_cycle = None
        idle_cycle = None
        corrections = []
        while True:
            upcoming = self.cycle + 1 - start

            # defect stream source, valid held until the transfer
            if abort_cycle is None and index < len(beats):
                if not offered and rng.random() >= gap:
                    offered = True
                    self.drive(dut.defect_i, beats[index])
                self.drive(dut.defect_valid_i, int(offered))
            else:
                offered = False
                self.drive(dut.defect_valid_i, 0)

            # abort request, one cycle
            fire = result is None and abort_cycle is None and (
                (abort_at is not None and upcoming >= abort_at)
                or (abort_after_stream is not None and stream_done is not None
                    and self.cycle + 1 - stream_done >= abort_after_stream))
            self.drive(dut.abort_i, int(fire))
            if fire:
                abort_cycle = upcoming
                offered = False
                self.drive(dut.defect_valid_i, 0)

            reset = result is None and (
                (reset_at is not None and upcoming >= reset_at)
                or (reset_after_stream is not None and stream_done is not None
                    and self.cycle + 1 - stream_done >= reset_after_stream))
            if reset:
                self.drive(dut.rst_ni, 0)
                self.drive_idle()
                for _ in range(8):
                    await self.tick()
                self.drive(dut.rst_ni, 1)
                return None
            await self.tick()

            if offered and int(dut.defect_ready_o.value):
                index += 1
                offered = False
                if index == len(beats):
                    stream_done = self.cycle
            if int(dut.corr_valid_o.value):
                word = self.corr_t.unpack(dut.corr_o.value.to_unsigned())
                corrections.append(Correction(
                    word["layer"],
                    word["plaq"]["i"] * CFG.HALF + word["plaq"]["jh"],
                    word["slot"], word["committed"]))
            if int(dut.result_valid_o.value):
                if result is not None:
                    raise Failure("second result pulse")
                result = self.result_t.unpack(
                    dut.result_o.value.to_unsigned())
                result_cycle = self.cycle
            if (result is not None and idle_cycle is None
                    and int(dut.idle_o.value)):
                idle_cycle = self.cycle
            if result is not None and self.cycle - result_cycle >= settle:
                break
            if result is None and self.cycle - start > desc.limit + 256:
                raise Failure(f"no result {self.cycle - start} cycles after "
                              "dispatch")
        self.drive(dut.abort_i, 0)
        self.drive(dut.defect_valid_i, 0)
        result["cycles"] = result_cycle - start
        result["abort_cycle"] = abort_cycle
        result["idle"] = None if idle_cycle is None else idle_cycle - start
        result["consumed"] = index
        return result, corrections

    # checks
    def compare(self, name, desc, defects, seen, seen_corr, expect=None):
        """Compare one window with the model. Returns the model result."""
        model = decode(desc, defects, D_MAX) if expect is None else expect
        problems = []
        if seen["cycles"] > desc.limit:
            problems.append(f"result after {seen['cycles']} cycles, limit "
                            f"{desc.limit}")
        if seen["backstop"]:
            problems.append("backstop fired")
        if seen["aborted"]:
            problems.append("aborted without an abort request")
        if seen["win"] != desc.win:
            problems.append(f"win {seen['win']} != {desc.win}")
        for field in RESULT_FIELDS:
            expected = getattr(model, field)
            if seen[field] != expected:
                problems.append(f"{field}: expected {expected:#x}, "
                                f"seen {seen[field]:#x}")
        exp_set = {c.key(): c.committed for c in model.corrections}
        seen_set = {}
        for corr in seen_corr:
            if corr.key() in seen_set:
                problems.append(f"edge corrected twice: {corr}")
            seen_set[corr.key()] = corr.committed
        if exp_set != seen_set:
            missing = sorted(set(exp_set) - set(seen_set))
            extra = sorted(set(seen_set) - set(exp_set))
            wrong = sorted(k for k in set(exp_set) & set(seen_set)
                           if exp_set[k] != seen_set[k])
            problems.append(f"corrections: missing {missing}, extra {extra}, "
                            f"committed wrong {wrong}")
        try:
            check_corrections(desc, defects, seen_corr, D_MAX,
                              seen["overflow"])
        except InvariantError as err:
            problems.append(f"invariant: {err}")
        if problems:
            self.report(name, desc, defects, model, seen, seen_corr, problems)
        self.measure.append((desc, defects, model, seen["cycles"]))
        return model

    def report(self, name, desc, defects, model, seen, seen_corr, problems):
        case = {
            "test": name, "seed": self.seed, "d_max": D_MAX,
            "descriptor": describe(desc), "defects": defects,
            "expected": model.summary() | {
                "corrections": sorted(c.key() + (c.committed,)
                                      for c in model.corrections)},
            "seen": {k: seen[k] for k in RESULT_FIELDS + ("cycles",)} | {
                "corrections": sorted(c.key() + (c.committed,)
                                      for c in seen_corr)},
            "problems": problems,
        }
        self.failures.append(case)
        self.log.error("MISMATCH seed %d %s: %s\n  descriptor %s\n  "
                       "defects %s", self.seed, name, "; ".join(problems),
                       describe(desc), defects)
        dump = Path(os.environ.get("SBQ_FAILURE_DUMP",
                                   "engine_failures.jsonl"))
        with dump.open("a") as handle:
            handle.write(json.dumps(case) + "\n")

    def finish(self):
        dut = self.dut
        dut._log.info(
            "worst pass overhead %d (CostGrowPass + CostFusePass %d), worst "
            "first answer in pass cycle %d, worst first visit in pass cycle "
            "%d, worst fusion tail after the last entry %d",
            int(dut.worst_pass_overhead.value),
            COST_GROW_PASS + COST_FUSE_PASS,
            int(dut.worst_first_answer.value),
            int(dut.worst_first_visit.value), int(dut.worst_fusion_tail.value))
        if self.failures:
            raise AssertionError(f"{len(self.failures)} window(s) disagree "
                                 "with the model (seed "
                                 f"{self.seed}), see the log")


async def new_bench(dut, salt):
    seed = SEED * 1000 + salt
    bench = EngineBench(dut, seed)
    await bench.start()
    return bench, np.random.default_rng(seed)


async def check_window(bench, rng, name, desc, defects, gap=None):
    gap = float(rng.choice([0.0, 0.0, 0.3])) if gap is None else gap
    seen, corrections = await bench.run_window(desc, defects, rng, gap=gap)
    return bench.compare(name, desc, defects, seen, corrections)


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_worked_example(dut):
    bench, rng = await new_bench(dut, 1)
    geo = Geometry(3, D_MAX, BASIS_X)
    p = geo.p(1, 1)
    desc = descriptor_b(3, BASIS_X, 1, limit=5000)
    model = await check_window(bench, rng, "worked example", desc, [(0, p)],
                               gap=0.0)
    assert model.steps == 180 and model.data_mask == 1
    bench.finish()


@cocotb.test()
async def test_random_kinds(dut):
    bench, rng = await new_bench(dut, 2)
    kinds = ["A", "A0", "B", "F", "R"]
    rates = [0.001, 0.003, 0.01, 0.02, 0.03]
    for n in range(WINDOWS):
        d = int(rng.choice(distances()))
        rate = float(rng.choice(rates))
        kind = kinds[n % len(kinds)]
        desc, defects = synthetic_window(rng, kind, d, rate)
        await check_window(bench, rng, f"random {kind} d={d} p={rate}", desc,
                           defects)
    bench.finish()


@cocotb.test()
async def test_experiment_windows(dut):
    bench, rng = await new_bench(dut, 3)
    count = 0
    while count < WINDOWS:
        d = int(rng.choice(distances()))
        rate = float(rng.choice([0.001, 0.005, 0.01, 0.03]))
        for desc, defects in experiment_windows(rng, d, rate):
            if count >= WINDOWS:
                break
            kind = "ABF"[desc.kind]
            await check_window(bench, rng, f"experiment {kind} d={d} "
                               f"p={rate}", desc, defects)
            count += 1
    bench.finish()


@cocotb.test()
async def test_overflow_prediction(dut):
    bench, rng = await new_bench(dut, 4)
    done = 0
    while done < max(6, WINDOWS // 2):
        d = int(rng.choice(distances()))
        kind = str(rng.choice(["A", "B", "F"]))
        desc, defects = synthetic_window(rng, kind, d, 0.02)
        full = decode(desc, defects, D_MAX)
        low = least_limit(desc, defects)
        if full.steps <= low + 8:
            continue
        limit = int(rng.integers(low, full.steps))
        desc = desc.replace(limit=limit)
        model = await check_window(bench, rng, f"overflow {kind} d={d} "
                                   f"limit={limit}", desc, defects)
        if not model.overflow:
            bench.log.info("limit %d above the reservation of this window",
                           limit)
        done += 1
    bench.finish()


@cocotb.test()
async def test_top_layer_full_window(dut):
    bench, rng = await new_bench(dut, 5)
    d = D_MAX
    for basis in (BASIS_X, BASIS_Z):
        geo = Geometry(d, D_MAX, basis)
        desc = descriptor_a(d, basis, 1, d, d, BASIS_X, limit=65535,
                            w_space=4, w_time=1)
        top = desc.layers - 1
        assert desc.layers == CFG.LAYERS_MAX
        picks = sorted(int(x) for x in rng.choice(
            geo.plaq_p, size=min(5, geo.S), replace=False))
        defects = [(top - 1, picks[0])] + [(top, p) for p in picks]
        model = await check_window(bench, rng, f"top layer {'XZ'[basis]}",
                                   desc, sorted(defects))
        assert any(c.layer == desc.layers for c in model.corrections)
    bench.finish()


@cocotb.test()
async def test_abort_then_window(dut):
    bench, rng = await new_bench(dut, 6)
    aborted = 0
    # idle again once the scrub slice after the aborted result is done
    depth = (CFG.LAYERS_MAX + 1) * CFG.VPL
    idle_bound = ABORT_CYCLES + -(-depth // SCRUB_DIVISOR) + 8
    for n in range(6):
        d = int(rng.choice(distances()[-2:]))
        desc, defects = synthetic_window(rng, "A", d, 0.03)
        model = decode(desc, defects, D_MAX)
        if n % 2 == 0:
            when = dict(abort_at=int(rng.integers(2, 3 + len(defects))))
        else:
            when = dict(abort_after_stream=int(rng.integers(1, 12)))
        seen, corrections = await bench.run_window(
            desc, defects, rng, gap=0.3, settle=idle_bound + 4, **when)
        if seen["abort_cycle"] is None:
            bench.compare("abort came too late", desc, defects, seen,
                          corrections, model)
        else:
            aborted += 1
            problems = []
            late = seen["cycles"] - seen["abort_cycle"]
            if not seen["aborted"]:
                problems.append("result without the aborted flag")
            if late > ABORT_CYCLES:
                problems.append(f"aborted result {late} cycles after abort")
            if (seen["idle"] is None
                    or seen["idle"] - seen["abort_cycle"] > idle_bound):
                problems.append(f"idle_o at {seen['idle']}, abort at "
                                f"{seen['abort_cycle']}")
            if seen["backstop"]:
                problems.append("backstop fired")
            if problems:
                bench.report(f"abort {when}", desc, defects, model, seen,
                             corrections, problems)
        desc2, defects2 = synthetic_window(rng, "B", d, 0.01)
        await check_window(bench, rng, "after abort", desc2, defects2)
    assert aborted >= 3
    bench.finish()


@cocotb.test()
async def test_reset_mid_window(dut):
    bench, rng = await new_bench(dut, 7)
    hits = 0
    for n in range(4):
        d = int(rng.choice(distances()[-2:]))
        desc, defects = synthetic_window(rng, "A", d, 0.03)
        if n % 2 == 0:
            when = dict(reset_at=int(rng.integers(2, 3 + len(defects))))
        else:
            when = dict(reset_after_stream=int(rng.integers(1, 8)))
        outcome = await bench.run_window(desc, defects, rng, **when)
        if outcome is None:
            hits += 1
            waited = await bench.wait_ready()
            bench.log.info("ready %d cycles after the reset", waited)
        else:
            bench.compare("reset came too late", desc, defects, *outcome)
        # dispatch as soon as ready_o is seen
        desc2, defects2 = synthetic_window(rng, "A", d, 0.01)
        await check_window(bench, rng, "after reset", desc2, defects2)
    assert hits >= 2
    bench.finish()


@cocotb.test()
async def test_back_to_back(dut):
    bench, rng = await new_bench(dut, 8)
    # more windows than window tags, alternating heavy and light
    count = 2 * (1 << 5) + 8 if D_MAX <= 7 else 40
    for n in range(count):
        d = int(rng.choice(distances()))
        rate = 0.03 if n % 2 == 0 else 0.002
        kind = str(rng.choice(["A", "B", "F"]))
        desc, defects = synthetic_window(rng, kind, d, rate)
        await check_window(bench, rng, f"back to back {n}", desc, defects,
                           gap=0.0)
    bench.finish()


@cocotb.test()
async def test_cycles_per_step(dut):
    bench, rng = await new_bench(dut, 9)
    d_set = [d for d in (5, 7, 11, 17) if d <= D_MAX]
    for d in d_set:
        bench.measure = []
        bench.idle_waits = []
        for n in range(16):
            rate = float(rng.choice([0.002, 0.005, 0.01, 0.02]))
            desc, defects = synthetic_window(rng, "A", d, rate)
            desc = desc.replace(w_space=2, w_time=2)
            await check_window(bench, rng, f"measure d={d}", desc, defects,
                               gap=0.0)
        rows, cycles = [], []
        for desc, defects, model, used in bench.measure:
            c = model.counts
            rows.append([1, c.loads, c.passes, c.fuse_passes, c.visits,
                         c.fuses, c.links, c.trees])
            cycles.append(used)
        fit = np.linalg.lstsq(np.array(rows, float), np.array(cycles, float),
                              rcond=None)[0]
        steps = [m.steps for _, _, m, _ in bench.measure]
        bench.log.info(
            "d=%d: %.0f cycles per window (model steps %.0f); per step kind: "
            "fixed %.1f, load %.2f, growth pass %.1f, fusion pass %.1f, "
            "visit %.2f, fuse %.2f, link %.2f, tree %.2f; result to idle "
            "%.1f", d, np.mean(cycles),
            np.mean(steps), *fit, 8 + np.mean(bench.idle_waits[1:]))
    bench.finish()


async def watch_passes(dut, errors):
    """Growth passes: one done per started pass, none after a clear."""
    grow = dut.u_engine.u_grow
    in_pass = False
    while True:
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        if not int(dut.rst_ni.value):
            in_pass = False
            continue
        if int(grow.pass_done_o.value):
            if not in_pass:
                errors.append("growth pass done without a started pass")
            in_pass = False
        if int(grow.clear_q.value):
            in_pass = False
        if int(grow.pass_start_i.value):
            in_pass = True


@cocotb.test()
async def test_growth_pass_handshake(dut):
    bench, rng = await new_bench(dut, 10)
    errors = []
    watcher = cocotb.start_soon(watch_passes(dut, errors))
    d_set = distances()[:2]
    for n in range(6):
        d = int(rng.choice(d_set))
        desc, defects = synthetic_window(rng, "A", d, 0.03)
        if n % 3 == 2:
            await bench.run_window(desc, defects, rng, abort_after_stream=int(
                rng.integers(1, 30)), settle=ABORT_CYCLES + 4)
        else:
            await check_window(bench, rng, f"handshake d={d}", desc, defects)
    await bench.wait_ready()
    watcher.cancel()
    assert not errors, errors[0]
    bench.finish()


async def watch_stops(dut, tally):
    """Where the growth unit finds the vertex that a stopped pass turns away."""
    grow = dut.u_engine.u_grow
    while True:
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        if not int(dut.rst_ni.value) or not int(grow.stop_first.value):
            continue
        if int(grow.read_busy.value):
            tally["read"] += 1
        elif int(grow.pend_any.value):
            tally["answered"] += 1
        else:
            tally["head"] += 1


class _NeedProbe(int):
    """A work limit that never stops growth and keeps every reservation the
    model compares with it."""

    def __new__(cls):
        probe = super().__new__(cls, 65535)
        probe.needs = []
        return probe

    def __lt__(self, need):
        self.needs.append(int(need))
        return False


def stop_limits(desc, defects):
    """The largest work limit that stops growth before each frontier vertex
    in turn, from the reservation of the engine reference."""
    probe = _NeedProbe()
    decode(desc.replace(limit=probe), defects, D_MAX)
    return sorted({need - 1 for need in probe.needs})


SWEEP_WINDOWS = int(os.environ.get("SBQ_SWEEP_WINDOWS", "0"))


@cocotb.test(skip=SWEEP_WINDOWS == 0)
async def test_stop_sweep(dut):
    """Heavy windows run once per frontier vertex with the work limit that
    makes the reservation stop growth just before it, and the stage that
    held the stopped vertex is counted (read stage, answered lookup or head
    of the list). Runs outside CI when SBQ_SWEEP_WINDOWS is set."""
    bench, rng = await new_bench(dut, 13)
    tally = dict(read=0, answered=0, head=0)
    watcher = cocotb.start_soon(watch_stops(dut, tally))
    done = 0
    while done < SWEEP_WINDOWS:
        d = int(rng.choice(distances()[-2:]))
        kind = str(rng.choice(["A", "B", "F"]))
        desc, defects = synthetic_window(rng, kind, d,
                                         float(rng.choice([0.03, 0.05, 0.1])))
        desc = desc.replace(w_space=int(rng.choice([1, 2])),
                            w_time=int(rng.choice([1, 2, 15])))
        low = least_limit(desc, defects)
        limits = [x for x in stop_limits(desc, defects) if x >= low]
        if not 10 <= len(limits) <= 400:
            continue
        for limit in limits:
            await check_window(bench, rng, f"sweep {kind} d={d} "
                               f"limit={limit}", desc.replace(limit=limit),
                               defects, gap=0.0)
        done += 1
        bench.log.info("sweep window %d: %d limits, stops by source %s",
                       done, len(limits), tally)
    watcher.cancel()
    bench.finish()


# =============================================================================
# Long random run
# =============================================================================

SOAK_RATES = (3e-4, 0.1)
SOAK_HEAVY = (0.02, 0.1)
SOAK_GAPS = [0.0, 0.1, 0.3, 0.6]


def soak_limit(rng, desc, defects):
    """A generous limit, the default BUDGET, or one below the model's full
    step count so that the window overflows. Stream stalls are applied only
    under the generous limit, because the step costs assume a source
    without bubbles."""
    pick = rng.random()
    if pick < 0.5:
        return 65535, float(rng.choice(SOAK_GAPS))
    if pick < 0.75:
        return 5000, 0.0
    full = decode(desc.replace(limit=65535), defects, D_MAX)
    low = least_limit(desc, defects)
    if full.steps <= low + 8:
        return 65535, float(rng.choice(SOAK_GAPS))
    return int(rng.integers(low, full.steps)), 0.0


def soak_source(rng):
    """Windows of one draw: a synthetic window of any kind or every window
    of a generated experiment, at a log-uniform noise rate or, half of the
    time, a heavy one."""
    d = int(rng.choice(distances()))
    if rng.random() < 0.5:
        rate = float(np.exp(rng.uniform(*np.log(SOAK_RATES))))
    else:
        rate = float(rng.uniform(*SOAK_HEAVY))
    if rng.random() < 0.2:
        return [(desc, defects, rate)
                for desc, defects in experiment_windows(rng, d, rate)]
    kind = str(rng.choice(["A", "A0", "B", "F", "R"]))
    desc, defects = synthetic_window(rng, kind, d, rate)
    return [(desc, defects, rate)]


async def idle_delay(bench, cycles):
    """Holds the dispatch back for some cycles after the engine is idle."""
    dut = bench.dut
    for _ in range(SCRUB_MAX):
        if int(dut.idle_o.value) and int(dut.ready_o.value):
            break
        await bench.tick()
        bench.check_quiet("before dispatch")
    for _ in range(cycles):
        await bench.tick()
        bench.check_quiet("while idle")


@cocotb.test()
async def test_soak(dut):
    """Random windows of every kind and distance, noise up to overflow,
    random bubbles on the defect stream and random dispatch delays, with an
    occasional abort or core reset. Every decoded window is checked per
    corrected edge."""
    bench, rng = await new_bench(dut, 11)
    depth = (CFG.LAYERS_MAX + 1) * CFG.VPL
    idle_bound = ABORT_CYCLES + -(-depth // SCRUB_DIVISOR) + 8
    tally = dict(windows=0, overflow=0, stalled=0, aborted=0, reset=0,
                 defects=0, corrections=0)
    queue = []
    current = Path(os.environ.get("SBQ_FAILURE_DUMP",
                                  "engine_failures.jsonl")).with_suffix(
                                      ".current")
    while tally["windows"] < SOAK_WINDOWS:
        if not queue:
            queue = soak_source(rng)
        desc, defects, rate = queue.pop(0)
        limit, gap = soak_limit(rng, desc, defects)
        desc = desc.replace(limit=limit)
        if rng.random() < 0.3:
            await idle_delay(bench, int(rng.integers(1, 40)))
        name = (f"soak {tally['windows']} {'ABF'[desc.kind]} d={desc.d} "
                f"p={rate:.4f} limit={limit} gap={gap}")
        current.write_text(json.dumps({
            "test": name, "seed": bench.seed, "d_max": D_MAX,
            "descriptor": describe(desc), "defects": defects, "gap": gap}))
        pick = rng.random()
        if pick < 0.01:
            outcome = await bench.run_window(
                desc, defects, rng, gap=gap,
                reset_after_stream=int(rng.integers(1, 40)))
            if outcome is None:
                tally["reset"] += 1
                await bench.wait_ready()
                continue
            model = decode(desc, defects, D_MAX)
            bench.compare(name, desc, defects, *outcome, model)
        elif pick < 0.04:
            seen, corrections = await bench.run_window(
                desc, defects, rng, gap=gap, settle=idle_bound + 4,
                abort_after_stream=int(rng.integers(1, 40)))
            # an abort that meets the result pulse finds the window done
            if (seen["abort_cycle"] is not None
                    and (seen["abort_cycle"] < seen["cycles"]
                         or seen["aborted"])):
                tally["aborted"] += 1
                if not seen["aborted"] or seen["backstop"]:
                    bench.report(name + " aborted", desc, defects,
                                 decode(desc, defects, D_MAX), seen, [],
                                 [f"abort in cycle {seen['abort_cycle']}, "
                                  f"result in cycle {seen['cycles']} with "
                                  f"aborted {seen['aborted']} and backstop "
                                  f"{seen['backstop']}"])
                continue
            model = decode(desc, defects, D_MAX)
            bench.compare(name, desc, defects, seen, corrections, model)
        else:
            model = await check_window(bench, rng, name, desc, defects,
                                       gap=gap)
        tally["windows"] += 1
        tally["overflow"] += model.overflow
        tally["stalled"] += gap > 0
        tally["defects"] += len(defects)
        tally["corrections"] += len(model.corrections)
        if tally["windows"] % 50 == 0:
            bench.log.info("soak progress %s, %d failing", tally,
                           len(bench.failures))
    bench.log.info("soak seed %d done: %s, %d failing", bench.seed, tally,
                   len(bench.failures))
    bench.finish()


# =============================================================================
# Recorded cases
# =============================================================================

CASE_FILE = os.environ.get("SBQ_CASE")
CASES = Path(__file__).resolve().parent / "cases"


@cocotb.test(skip=not CASE_FILE)
async def test_recorded_case(dut):
    """One window of a case file, straight after reset, against the model.
    Runs in its own simulation, because a case may stop it with an
    assertion."""
    case = json.loads(Path(CASE_FILE).read_text())
    bench, rng = await new_bench(dut, 12)
    desc = Descriptor(**case["descriptor"])
    defects = [tuple(x) for x in case["defects"]]
    await check_window(bench, rng, case["name"], desc, defects,
                       gap=case["gap"])
    bench.finish()


CASE_LIST = os.environ.get("SBQ_CASE_LIST")
BATCH_MONITORS = ("worst_pass_overhead", "worst_first_answer",
                  "worst_first_visit", "worst_fusion_tail")


@cocotb.test(skip=not CASE_LIST)
async def test_case_batch(dut):
    """The case files named in SBQ_CASE_LIST, back to back in one
    simulation. One line per window goes to SBQ_CASE_REPORT, and the file
    of the window under way to its .current twin, so that a run stopped by
    an assertion names its window and the caller can go on after it."""
    names = Path(CASE_LIST).read_text().split()
    report = Path(os.environ["SBQ_CASE_REPORT"])
    current = report.with_suffix(".current")
    bench, rng = await new_bench(dut, 14)
    for name in names:
        case = json.loads(Path(name).read_text())
        desc = Descriptor(**case["descriptor"])
        defects = [tuple(x) for x in case["defects"]]
        current.write_text(name)
        model = decode(desc, defects, D_MAX)
        failed = len(bench.failures)
        monitors = [m for m in BATCH_MONITORS if hasattr(dut, m)]
        for monitor in monitors:
            bench.drive(getattr(dut, monitor), 0)
        seen, corrections = await bench.run_window(desc, defects, rng,
                                                   gap=case["gap"])
        bench.compare(case["name"], desc, defects, seen, corrections, model)
        line = {"case": name, "steps": model.steps, "cycles": seen["cycles"],
                "margin": model.steps - seen["cycles"],
                "overflow": model.overflow, "backstop": seen["backstop"],
                "limit": desc.limit,
                "problems": (bench.failures[-1]["problems"]
                             if len(bench.failures) > failed else [])}
        line |= {m: int(getattr(dut, m).value) for m in monitors}
        with report.open("a") as handle:
            handle.write(json.dumps(line) + "\n")
    current.unlink(missing_ok=True)
    bench.finish()


# =============================================================================
# Builds
# =============================================================================

def engine_sources():
    rtl = sbq_runner.RTL
    files = sbq_runner.read_filelist("sbq_engine.f")
    pkg = str(rtl / "sbq_pkg.sv")
    files = [pkg] + [f for f in files if f != pkg]
    return files + [str(sbq_runner.TB / "sbq_engine_tb.sv")]


def run_build(d_max, windows, testcase=None, seed=1, soak=None,
              dump_name="engine_failures.jsonl", extra=None):
    build = f"engine_d{d_max}"
    dump = sbq_runner.build_dir(build) / dump_name
    if dump.exists():
        dump.unlink()
    env = {"SBQ_DMAX": str(d_max), "SBQ_ENGINES": "4", "SBQ_SEED": str(seed),
           "SBQ_WINDOWS": str(windows), "SBQ_FAILURE_DUMP": str(dump)}
    if soak is not None:
        env["SBQ_SOAK_WINDOWS"] = str(soak)
    env.update(extra or {})
    try:
        sbq_runner.run(
            "sbq_engine_tb", engine_sources(), "test_engine", build,
            parameters={"DMax": d_max, "NumEngines": 4}, testcase=testcase,
            seed=seed, extra_env=env)
    except (SystemExit, RuntimeError) as exc:
        # a stopped simulation (an assertion) leaves its window in the
        # current-window file
        raise AssertionError(f"engine tests failed at D_MAX = {d_max}; "
                             f"failing windows in {dump}, last window "
                             f"started in {dump.with_suffix('.current')}"
                             ) from exc


def test_package_step_costs():
    """The step costs of the RTL package are the specification's."""
    package = read_localparams()
    wrong = {name: (package.get(name), value)
             for name, value in STEP_COSTS.items()
             if package.get(name) != value}
    assert not wrong, f"package value, specification value: {wrong}"


# More windows on the default build, few on the largest
@pytest.mark.parametrize("d_max,windows", [
    (3, 16), (5, 16), (7, 16), (11, 40), (17, 6)])
def test_engine(d_max, windows):
    run_build(d_max, windows)


def recorded_cases():
    return sorted(p.name for p in CASES.glob("engine_*.json"))


# Cases found by the long runs and the dense-window search. Each stays here,
# marked as a strict expected failure with its reason while it fails.
CASE_ISSUES = {}


@pytest.mark.parametrize("name", [
    pytest.param(name, marks=pytest.mark.xfail(
        reason=CASE_ISSUES[name], strict=True))
    if name in CASE_ISSUES else name for name in recorded_cases()])
def test_engine_case(name):
    case = json.loads((CASES / name).read_text())
    d_max = case["d_max"]
    sbq_runner_env = {"SBQ_CASE": str(CASES / name)}
    run_build(d_max, WINDOWS, testcase="test_recorded_case", seed=1,
              dump_name=f"case_{Path(name).stem}.jsonl",
              extra=sbq_runner_env)


# Stopped passes at every frontier vertex, outside CI (SBQ_SWEEP_WINDOWS)
@pytest.mark.skipif(SWEEP_WINDOWS == 0,
                    reason="long run outside CI, set SBQ_SWEEP_WINDOWS")
@pytest.mark.parametrize("d_max", [3, 5, 11])
def test_engine_stop_sweep(d_max):
    run_build(d_max, WINDOWS, testcase="test_stop_sweep", seed=1,
              dump_name="sweep_failures.jsonl",
              extra={"SBQ_SWEEP_WINDOWS": str(SWEEP_WINDOWS)})


# Long random run outside CI (make soak-engine), in runs of SOAK_CHUNK
# windows, each on its own seed so that a failing run can be repeated alone
SOAK_TOTAL = int(os.environ.get("SBQ_SOAK_TOTAL", "0"))
SOAK_CHUNK = 250


@pytest.mark.skipif(SOAK_TOTAL == 0,
                    reason="long run outside CI, see make soak-engine")
@pytest.mark.parametrize("d_max", [3, 5, 11, 17])
def test_engine_soak(d_max):
    first = int(os.environ.get("SBQ_SOAK_FIRST_SEED", "101"))
    failed = []
    done = 0
    seed = first
    while done < SOAK_TOTAL:
        count = min(SOAK_CHUNK, SOAK_TOTAL - done)
        outcome = "passed"
        try:
            run_build(d_max, WINDOWS, testcase="test_soak", seed=seed,
                      soak=count, dump_name=f"soak_failures_{seed}.jsonl")
        except AssertionError as err:
            failed.append(f"seed {seed}: {err}")
            outcome = "failed"
        print(f"soak D_MAX {d_max}: seed {seed}, {count} windows, {outcome}",
              flush=True)
        done += count
        seed += 1
    assert not failed, "; ".join(failed)
