# =============================================================================
# test_engine_circuit.py : engine bench of circuit-level windows
# =============================================================================

import json
import os
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import sbq_runner  # noqa: E402
import test_engine as engine  # noqa: E402
from model.checker import check_result  # noqa: E402
from model.circuit import graph, slab_word, uniform_slab  # noqa: E402
from model.circuit_noise import CircuitNoise  # noqa: E402
from model.constants import (  # noqa: E402
    ABORT_CYCLES, BASIS_X, BASIS_Z, GRAPH_CIRCUIT, GRAPH_PHENOM,
    SCRUB_DIVISOR, Cfg)
from model.experiment import CIRCUIT_CLASSES, dispatch_threshold  # noqa: E402
from model.geometry import Geometry  # noqa: E402
from model.structs import Types  # noqa: E402
from model.unionfind import Descriptor, decode  # noqa: E402
from model.windows import (  # noqa: E402
    decode_all, descriptor_a, descriptor_b, descriptor_f, plan)

D_MAX = engine.D_MAX
WINDOWS = engine.WINDOWS
CFG = engine.CFG
HALF = CFG.HALF
VPL = CFG.VPL
FIELDS = 9
KINDS = ("A", "A0", "B", "F", "R")
SLAB_TIMINGS = ("first", "latest", "between")
RATES = (0.001, 0.003, 0.006, 0.012)
LONG = bool(os.environ.get("SBQ_LONG"))


# =============================================================================
# Stimulus
# =============================================================================

def random_slab(rng, d, basis, low=1, high=15):
    """Weights low..high in every field that an edge of run-time d uses,
    and any value, 0 included, in the fields that no edge reads."""
    geo = Geometry(d, D_MAX, basis)
    used = graph(d, D_MAX, basis).slab_fields()
    words = []
    for p in range(VPL):
        fields = {}
        position = geo.ij(p) if p < (d + 1) * HALF else None
        live = used.get(position, []) if position else []
        for field in range(FIELDS):
            if field in live:
                fields[field] = int(rng.integers(low, high + 1))
            else:
                fields[field] = int(rng.integers(0, 16))
        words.append(slab_word(fields))
    return tuple(words)


def pick_slab(rng, d, basis):
    pick = rng.random()
    if pick < 0.2:
        return uniform_slab(D_MAX, 2), "all 2"
    if pick < 0.4:
        return random_slab(rng, d, basis, 1, 3), "1..3"
    return random_slab(rng, d, basis), "1..15"


_NOISE = {}


def circuit_defects(rng, desc, rate):
    """Defect stream of independent edge faults over the window's graph,
    every class at one rate or, a third of the time, one class at four
    times the rate of the others."""
    key = (D_MAX, desc.d, desc.basis, desc.layers,
           int(bool(desc.lower_open)), int(bool(desc.upper_open)))
    noise = _NOISE.get(key)
    if noise is None:
        noise = CircuitNoise(desc.d, D_MAX, desc.basis, desc.layers,
                             {name: 1.0 for name in CIRCUIT_CLASSES},
                             key[4], key[5])
        noise.classes = np.array([CIRCUIT_CLASSES.index(edge.edge_class)
                                  for edge in noise.edges], dtype=np.int64)
        _NOISE[key] = noise
    factors = np.ones(len(CIRCUIT_CLASSES))
    if rng.random() < 1 / 3:
        factors[int(rng.integers(len(CIRCUIT_CLASSES)))] = 4.0
    fired = rng.random(len(noise.edges)) < rate * factors[noise.classes]
    layers, _ = noise.apply(fired)
    return [(t, p) for t, layer in enumerate(layers) for p in layer]


def circuit_window(rng, kind, d, rate, limit=65535):
    """A circuit-level window of one kind with its own random slab. Kinds:
    A (both time boundaries open), A0 (round 0, closed below for the
    initialized basis), B (closed, artificial defects on both sides),
    F (after an A window or alone, open or closed above) and R (F alone
    from round 0, closed above by the closing layer of the readout
    basis)."""
    basis = int(rng.integers(2))
    init = int(rng.integers(2))
    geo = Geometry(d, D_MAX, basis)
    if rng.random() < 0.6:
        c = u = d
    else:
        c, u = (int(x) for x in rng.integers(1, d + 1, size=2))
    slab, slab_name = pick_slab(rng, d, basis)
    # class weights that circuit mode must not read
    common = dict(limit=limit, graph=GRAPH_CIRCUIT, slab=slab,
                  w_space=int(rng.integers(1, 16)),
                  w_time=int(rng.integers(1, 16)))
    if kind == "A":
        desc = descriptor_a(d, basis, 1, c, u, init, **common)
    elif kind == "A0":
        desc = descriptor_a(d, basis, 0, c, u, init, **common)
    elif kind == "B":
        desc = descriptor_b(d, basis, u, **common).replace(
            art_lo=engine.random_mask(rng, geo, 4 * rate),
            art_hi=engine.random_mask(rng, geo, 4 * rate))
    else:
        alone = kind == "R" or rng.random() < 0.3
        n = int(rng.integers(1, (c + u if alone else c + 2 * u) + 1))
        upper_open = kind == "F" and rng.random() < 0.5
        desc = descriptor_f(d, basis, n, alone, upper_open, init, **common)
        if not alone:
            desc = desc.replace(art_lo=engine.random_mask(rng, geo, 4 * rate))
    desc = desc.replace(win=int(rng.integers(CFG.WIN_ENTRIES)))
    return desc, circuit_defects(rng, desc, rate), slab_name


def experiment_windows(rng, d, rate, limit=65535):
    """Every window of one circuit-level experiment, A results feeding B
    and F. Each basis is faulted over its own layers: the initialized basis
    is closed below by round 0, the readout basis closed above by its
    closing layer, and a basis that is neither is open at that end."""
    init, readout = (int(x) for x in rng.integers(2, size=2))
    rounds = int(rng.integers(1, 5 * d + 2))
    if rng.random() < 0.6:
        c = u = d
    else:
        c, u = (int(x) for x in rng.integers(1, d + 1, size=2))
    windows = plan(d, c, u, rounds, init, readout, closing=True, limit=limit,
                   graph=GRAPH_CIRCUIT)
    layers = {}
    slabs = {}
    for basis in (BASIS_X, BASIS_Z):
        count = rounds + (basis == readout)
        lower, upper = int(basis != init), int(basis != readout)
        probe = Descriptor(basis=basis, d=d, layers=count, lower_open=lower,
                           upper_open=upper, space_lo=0, space_hi=0,
                           time_lo=0, time_hi=0)
        stream = circuit_defects(rng, probe, rate)
        layers[basis] = [[p for t, p in stream if t == n]
                         for n in range(count)]
        slabs[basis] = pick_slab(rng, d, basis)
    for win in windows:
        win.desc = win.desc.replace(slab=slabs[win.basis][0])
    decode_all(windows, layers, D_MAX)
    return [(w.desc.replace(win=int(rng.integers(CFG.WIN_ENTRIES))),
             w.defects, f"{w.name} rounds={rounds} c={c} u={u} "
             f"slab {slabs[w.basis][1]}") for w in windows]


def least_limit(desc, defects):
    return dispatch_threshold(desc.entries(defects), desc.slab_words(D_MAX))


def overflow_limit(rng, desc, defects):
    """A limit below the full step count of the window, or None when the
    window has no room for one."""
    full = decode(desc.replace(limit=65535), defects, D_MAX)
    low = least_limit(desc, defects)
    if full.steps <= low + 8:
        return None
    return int(rng.integers(low, full.steps))


def distances():
    return engine.distances()


# =============================================================================
# Bench
# =============================================================================

class CircuitBench(engine.EngineBench):
    """The engine bench with the graph field and the slab port. Slab beats
    start in the cycle after the dispatch ("first"), in the first cycle in
    which the engine takes a defect beat ("latest"), or in a random cycle
    between the two, and then follow one per cycle."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.slab_t = engine.TYPES["slab_t"]
        self.slab_timing = "first"
        self.slab_beats = []
        self.slab_due = None
        self.slab_sent = 0
        self.dispatch_cycle = None
        self.delays = []
        self.delay_rng = np.random.default_rng(seed + 1)

    def dispatch_word(self, desc):
        return super().dispatch_word(desc) | self.dispatch_t.pack(
            {"graph": desc.graph})

    def slab_words(self, desc):
        beats = []
        for p in range(desc.slab_words(D_MAX)):
            i, jh = divmod(p, HALF)
            beats.append(self.slab_t.pack({"plaq": {"i": i, "jh": jh},
                                           "word": desc.slab[p]}))
        return beats

    async def run_window(self, desc, defects, rng, slab_timing=None,
                         **options):
        self.slab_beats = self.slab_words(desc)
        self.slab_sent = 0
        self.slab_due = None
        self.dispatch_cycle = None
        self.slab_timing = slab_timing or str(rng.choice(SLAB_TIMINGS))
        outcome = await super().run_window(desc, defects, rng, **options)
        if outcome is not None:
            outcome[0]["slab_short"] = len(self.slab_beats) - self.slab_sent
        self.slab_beats = []
        return outcome

    async def tick(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        # the engine's defect ready for the coming edge, before any input
        # of this cycle changes
        ready = int(dut.defect_ready_o.value)
        for sig, value in self.pending:
            if sig is dut.dispatch_valid_i and value:
                self.dispatch_cycle = self.cycle
            if sig is dut.rst_ni and not value:
                self.slab_beats = []
            sig.value = value
        self.pending = []
        self.drive_slab(ready)
        await ReadOnly()

    def drive_slab(self, ready):
        dut = self.dut
        start = self.dispatch_cycle
        if not self.slab_beats or start is None or self.cycle <= start:
            dut.slab_valid_i.value = 0
            return
        if self.slab_due is None:
            first_ready = ready or self.slab_timing == "first"
            if self.slab_timing == "between" and not first_ready:
                first_ready = self.delay_rng.random() < 0.3
            if not first_ready:
                dut.slab_valid_i.value = 0
                return
            self.slab_due = self.cycle
            self.delays.append(self.cycle - start - 1)
        if self.slab_sent < len(self.slab_beats):
            dut.slab_valid_i.value = 1
            dut.slab_i.value = self.slab_beats[self.slab_sent]
            self.slab_sent += 1
        else:
            dut.slab_valid_i.value = 0

    def compare(self, name, desc, defects, seen, seen_corr, expect=None):
        """The engine bench's comparison, with the cycles against the step
        count, the slab words still due at the result and the wrong
        data-mask qubits added to the problems of the window."""
        model = decode(desc, defects, D_MAX) if expect is None else expect
        self.extra = []
        if seen["cycles"] > model.steps and not seen["aborted"]:
            self.extra.append(f"result after {seen['cycles']} cycles, above "
                              f"the step count {model.steps}")
        if seen.get("slab_short"):
            self.extra.append(f"result with {seen['slab_short']} slab words "
                              "still to come")
        wrong = seen["data_mask"] ^ model.data_mask
        if wrong:
            self.extra.append("data-mask qubits (r, c) wrong: " + ", ".join(
                str(divmod(bit, D_MAX)) for bit in range(wrong.bit_length())
                if wrong >> bit & 1))
        super().compare(name, desc, defects, seen, seen_corr, model)
        if self.extra:
            self.report(name, desc, defects, model, seen, seen_corr, [])
        return model

    def report(self, name, desc, defects, model, seen, seen_corr, problems):
        problems = list(problems) + getattr(self, "extra", [])
        self.extra = []
        super().report(name, desc, defects, model, seen, seen_corr, problems)


async def new_bench(dut, salt):
    seed = engine.SEED * 1000 + salt
    bench = CircuitBench(dut, seed)
    await bench.start()
    return bench, np.random.default_rng(seed)


async def check_window(bench, rng, name, desc, defects, gap=None,
                       slab_timing=None):
    gap = float(rng.choice([0.0, 0.0, 0.3])) if gap is None else gap
    seen, corrections = await bench.run_window(
        desc, defects, rng, gap=gap, slab_timing=slab_timing)
    return bench.compare(f"{name} slab timing {bench.slab_timing} gap {gap}",
                         desc, defects, seen, corrections)


def shape(kind, desc):
    """Window kind with its time boundaries, o for open and c for closed."""
    return (f"{kind}:{'co'[bool(desc.lower_open)]}"
            f"{'co'[bool(desc.upper_open)]}")


def finish(bench, tally=None):
    cycles = [used for _, _, _, used in bench.measure]
    bench.log.info("%d windows compared, %d to %d cycles each",
                   len(cycles), min(cycles, default=0), max(cycles, default=0))
    if bench.delays:
        bench.log.info("slab start after the dispatch: %d to %d cycles late "
                       "over %d windows", min(bench.delays), max(bench.delays),
                       len(bench.delays))
    if tally is not None:
        bench.log.info("seed %d: %s", bench.seed, tally)
    bench.finish()


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_phen_windows(dut):
    """Phenomenological windows through the circuit bench's dispatch and
    slab path: the harness itself, with the graph field at 0."""
    bench, rng = await new_bench(dut, 21)
    for n in range(max(5, WINDOWS // 2)):
        d = int(rng.choice(distances()))
        kind = KINDS[n % len(KINDS)]
        rate = float(rng.choice([0.003, 0.01, 0.03]))
        desc, defects = engine.synthetic_window(rng, kind, d, rate)
        assert desc.graph == GRAPH_PHENOM
        await check_window(bench, rng, f"phen {kind} d={d} p={rate}", desc,
                           defects)
    finish(bench)


@cocotb.test()
async def test_circuit_worked_example(dut):
    """The worked example of the circuit-level graph: d = 3, basis X, two
    layers closed below and open above, every weight 2, a BD fault."""
    bench, rng = await new_bench(dut, 22)
    geo = Geometry(3, D_MAX, BASIS_X)
    desc = Descriptor(basis=BASIS_X, d=3, layers=2, lower_open=0,
                      upper_open=1, space_lo=0, space_hi=1, time_lo=0,
                      time_hi=2, limit=5000, graph=GRAPH_CIRCUIT,
                      slab=uniform_slab(D_MAX, 2))
    defects = [(0, geo.p(0, 2)), (1, geo.p(1, 1))]
    model = await check_window(bench, rng, "circuit worked example", desc,
                               defects, gap=0.0, slab_timing="first")
    assert model.steps == 136 + 4 * HALF, model.steps
    assert model.data_mask == 1 << geo.dq_bit(0, 1)
    finish(bench)


@cocotb.test()
async def test_circuit_single_edges(dut):
    """Every edge of a small window faulted alone, open at both time ends
    so that boundary edges of layer 0 and of the virtual layer are there:
    each class, hooks at the space boundary included."""
    bench, rng = await new_bench(dut, 23)
    for basis in (BASIS_X, BASIS_Z):
        d = 3 if basis == BASIS_X else min(5, D_MAX)
        desc = Descriptor(basis=basis, d=d, layers=2, lower_open=1,
                          upper_open=1, space_lo=0, space_hi=1, time_lo=1,
                          time_hi=2, cross_lo_en=1, cross_lo_layer=1,
                          cross_hi_en=1, cross_hi_layer=2, limit=5000,
                          graph=GRAPH_CIRCUIT, kind=0)
        g = graph(d, D_MAX, basis)
        edges = g.edges(2, 1, 1)
        if d > 3:
            edges = [edges[int(k)] for k in sorted(
                rng.choice(len(edges), size=min(40 if D_MAX <= 11 else 20,
                                                len(edges)),
                           replace=False))]
        for n, edge in enumerate(edges):
            slab = (uniform_slab(D_MAX, 2) if n % 2 == 0
                    else random_slab(rng, d, basis))
            ends = sorted(g.vertex(*end) for end, real in (
                (edge.owner, edge.owner_real), (edge.far, edge.far_real))
                if real)
            defects = [divmod(v, VPL) for v in ends]
            await check_window(
                bench, rng, f"single {edge.edge_class} {edge.owner} code "
                f"{edge.code} d={d} {'XZ'[basis]}",
                desc.replace(slab=slab, win=n % CFG.WIN_ENTRIES), defects)
    finish(bench)


@cocotb.test()
async def test_circuit_random_kinds(dut):
    """Random circuit-level windows of every kind and distance."""
    bench, rng = await new_bench(dut, 24)
    tally = dict(windows=0, defects=0, corrections=0, shapes=set())
    for n in range(WINDOWS):
        d = int(rng.choice(distances()))
        rate = float(rng.choice(RATES))
        kind = KINDS[n % len(KINDS)]
        desc, defects, slab_name = circuit_window(rng, kind, d, rate)
        model = await check_window(
            bench, rng, f"circuit {kind} d={d} p={rate} slab {slab_name}",
            desc, defects)
        tally["windows"] += 1
        tally["defects"] += len(defects)
        tally["corrections"] += len(model.corrections)
        tally["shapes"].add(shape(kind, desc))
    finish(bench, tally)


@cocotb.test()
async def test_circuit_experiment_windows(dut):
    """Every window of generated circuit-level experiments in dependency
    order, A crossing masks feeding the B and F windows."""
    bench, rng = await new_bench(dut, 25)
    count = 0
    shapes = set()
    while count < WINDOWS:
        d = int(rng.choice(distances()))
        rate = float(rng.choice(RATES))
        for desc, defects, name in experiment_windows(rng, d, rate):
            if count >= WINDOWS:
                break
            await check_window(bench, rng, f"experiment {name} d={d} "
                               f"p={rate}", desc, defects)
            shapes.add(shape("ABF"[desc.kind], desc))
            count += 1
    finish(bench, dict(windows=count, shapes=shapes))


@cocotb.test()
async def test_circuit_overflow(dut):
    """Windows with a limit below their full step count, so that growth or
    fusion stops and the even and flagged clusters alone are peeled."""
    bench, rng = await new_bench(dut, 26)
    tally = dict(windows=0, overflow=0, peeled=0, growth=0, fusion=0)
    while tally["windows"] < max(6, WINDOWS // 2):
        d = int(rng.choice(distances()))
        kind = str(rng.choice(["A", "B", "F"]))
        desc, defects, slab_name = circuit_window(
            rng, kind, d, float(rng.choice([0.006, 0.012, 0.02])))
        limit = overflow_limit(rng, desc, defects)
        if limit is None:
            continue
        desc = desc.replace(limit=limit)
        model = await check_window(bench, rng, f"overflow {kind} d={d} "
                                   f"limit={limit} slab {slab_name}", desc,
                                   defects, gap=0.0)
        tally["windows"] += 1
        tally["overflow"] += model.overflow
        tally["peeled"] += bool(model.overflow and model.corrections)
        if model.counts.stop:
            tally[model.counts.stop] += 1
    assert tally["overflow"] >= tally["windows"] // 2, tally
    assert tally["peeled"] >= 1, tally
    finish(bench, tally)


@cocotb.test()
async def test_mode_change(dut):
    """Phenomenological and circuit-level windows alternate on one engine,
    each dispatched as soon as the engine is idle."""
    bench, rng = await new_bench(dut, 27)
    for n in range(max(8, WINDOWS // 2)):
        d = int(rng.choice(distances()))
        kind = str(rng.choice(KINDS))
        if n % 2 == 0:
            desc, defects = engine.synthetic_window(rng, kind, d, 0.02)
            name = f"mode change phen {kind} d={d}"
        else:
            desc, defects, slab_name = circuit_window(rng, kind, d, 0.006)
            name = f"mode change circuit {kind} d={d} slab {slab_name}"
        if rng.random() < 0.25:
            limit = overflow_limit(rng, desc, defects)
            desc = desc if limit is None else desc.replace(limit=limit)
        await check_window(bench, rng, f"{name} limit={desc.limit}", desc,
                           defects, gap=0.0)
    finish(bench)


@cocotb.test()
async def test_slab_latest(dut):
    """Slab beats that start in the last cycle the port allows, with and
    without bubbles on the defect stream."""
    bench, rng = await new_bench(dut, 28)
    for n in range(max(6, WINDOWS // 3)):
        d = int(rng.choice(distances()))
        kind = KINDS[n % len(KINDS)]
        desc, defects, slab_name = circuit_window(rng, kind, d, 0.006)
        await check_window(bench, rng, f"slab latest {kind} d={d} slab "
                           f"{slab_name}", desc, defects,
                           gap=float(rng.choice([0.0, 0.5])),
                           slab_timing="latest")
    finish(bench)


@cocotb.test()
async def test_circuit_abort_and_reset(dut):
    """An abort or a core reset while the slab is loading or the window
    runs. Slab beats of an aborted window keep coming, as they do for the
    other copies, and the next window must decode as if alone."""
    bench, rng = await new_bench(dut, 31)
    depth = (CFG.LAYERS_MAX + 1) * CFG.VPL
    idle_bound = ABORT_CYCLES + -(-depth // SCRUB_DIVISOR) + 8
    aborted = 0
    for n in range(6 if D_MAX <= 11 else 2):
        d = int(rng.choice(distances()[-2:]))
        desc, defects, slab_name = circuit_window(rng, "A", d, 0.006)
        model = decode(desc, defects, D_MAX)
        name = f"abort {n} A d={d} slab {slab_name}"
        words = desc.slab_words(D_MAX)
        if n % 3 == 1:
            outcome = await bench.run_window(
                desc, defects, rng, gap=0.0,
                reset_at=int(rng.integers(2, 2 + words)))
            if outcome is None:
                await bench.wait_ready()
            else:
                bench.compare(name + " reset came too late", desc, defects,
                              *outcome, model)
        else:
            seen, corrections = await bench.run_window(
                desc, defects, rng, gap=0.0, settle=idle_bound + words + 4,
                abort_at=int(rng.integers(2, 2 + words)))
            if seen["abort_cycle"] is None or not seen["aborted"]:
                bench.compare(name + " abort came too late", desc, defects,
                              seen, corrections, model)
            else:
                aborted += 1
                late = seen["cycles"] - seen["abort_cycle"]
                problems = []
                if late > ABORT_CYCLES:
                    problems.append(f"aborted result {late} cycles after "
                                    "the abort")
                if seen["backstop"]:
                    problems.append("backstop fired")
                if problems:
                    bench.report(name, desc, defects, model, seen,
                                 corrections, problems)
        after, after_defects, after_slab = circuit_window(rng, "B", d, 0.006)
        await check_window(bench, rng, f"after {name}: B d={d} slab "
                           f"{after_slab}", after, after_defects)
    assert aborted >= 1
    finish(bench)


@cocotb.test()
async def test_circuit_top_layer(dut):
    """A full-size A window at D_MAX with defects in its top layer, whose
    inter-layer edges to the open boundary above are owned by the virtual
    layer."""
    bench, rng = await new_bench(dut, 29)
    d = D_MAX
    for basis in (BASIS_X, BASIS_Z):
        geo = Geometry(d, D_MAX, basis)
        # inter-layer edges light and space edges heavy, so that the top
        # layer's clusters reach the boundary above
        word = slab_word({0: 4, 1: 4, 2: 0, 3: 1, 4: 1, 5: 1, 6: 1, 7: 4,
                          8: 4})
        desc = descriptor_a(d, basis, 1, d, d, BASIS_X, limit=65535,
                            graph=GRAPH_CIRCUIT, slab=(word,) * VPL)
        top = desc.layers - 1
        picks = sorted(int(x) for x in rng.choice(
            geo.plaq_p, size=min(5, geo.S), replace=False))
        defects = sorted([(top - 1, picks[0])] + [(top, p) for p in picks])
        model = await check_window(bench, rng, f"top layer {'XZ'[basis]}",
                                   desc, defects)
        assert any(c.layer == desc.layers for c in model.corrections)
    finish(bench)


@cocotb.test()
async def test_circuit_stop_sweep(dut):
    """Windows run again at the limits that stop growth or fusion just
    before each visit or fusion-queue entry in turn, from the limit checks
    of the model. CI takes a few limits of each window, SBQ_LONG all."""
    bench, rng = await new_bench(dut, 33)
    tally = dict(windows=0, runs=0, growth=0, fusion=0)
    while tally["windows"] < (6 if LONG else 2):
        d = int(rng.choice(distances()[:3]))
        kind = str(rng.choice(["A", "B", "F"]))
        desc, defects, slab_name = circuit_window(rng, kind, d, 0.012)
        low = least_limit(desc, defects)
        limits = [x for x in engine.stop_limits(desc, defects) if x >= low]
        if not 10 <= len(limits) <= 300:
            continue
        if not LONG:
            limits = sorted(int(x) for x in rng.choice(limits, size=10,
                                                       replace=False))
        for limit in limits:
            model = await check_window(
                bench, rng, f"stop sweep {kind} d={d} limit={limit} slab "
                f"{slab_name}", desc.replace(limit=limit), defects, gap=0.0)
            tally["runs"] += 1
            if model.counts.stop:
                tally[model.counts.stop] += 1
        tally["windows"] += 1
    finish(bench, tally)


@cocotb.test()
async def test_circuit_dense(dut):
    """Heavy windows at a generous limit, for the cycles against the step
    count where passes and fusion queues are long."""
    bench, rng = await new_bench(dut, 30)
    for n in range(max(4 if D_MAX <= 11 else 2, WINDOWS // 4)):
        d = int(rng.choice(distances()[-2:]))
        kind = str(rng.choice(["A", "B", "F"]))
        desc, defects, slab_name = circuit_window(rng, kind, d, 0.03)
        await check_window(bench, rng, f"dense {kind} d={d} slab "
                           f"{slab_name}", desc, defects, gap=0.0)
    finish(bench)


CASE_FILE = os.environ.get("SBQ_CIRCUIT_CASE")


@cocotb.test(skip=not CASE_FILE)
async def test_replay(dut):
    """One window of a failure dump straight after reset: the line
    SBQ_CIRCUIT_CASE_LINE (0 by default) of the file SBQ_CIRCUIT_CASE, with
    the slab timing of SBQ_SLAB_TIMING and the bubble rate of SBQ_GAP."""
    lines = Path(CASE_FILE).read_text().splitlines()
    case = json.loads(lines[int(os.environ.get("SBQ_CIRCUIT_CASE_LINE",
                                               "0"))])
    bench, rng = await new_bench(dut, 32)
    fields = dict(case["descriptor"])
    fields["slab"] = tuple(fields.get("slab", ()))
    desc = Descriptor(**fields)
    defects = [tuple(x) for x in case["defects"]]
    await check_window(bench, rng, f"replay of {case['test']}", desc,
                       defects, gap=float(os.environ.get("SBQ_GAP", "0")),
                       slab_timing=os.environ.get("SBQ_SLAB_TIMING",
                                                  "first"))
    finish(bench)


# =============================================================================
# Builds
# =============================================================================

CIRCUIT_TESTS = [
    "test_circuit_worked_example", "test_circuit_single_edges",
    "test_circuit_random_kinds", "test_circuit_experiment_windows",
    "test_circuit_overflow", "test_mode_change", "test_slab_latest",
    "test_circuit_abort_and_reset", "test_circuit_top_layer",
    "test_circuit_stop_sweep", "test_circuit_dense"]


def run_build(d_max, windows, testcase, item, seed=1, extra=None):
    build = f"engine_d{d_max}"
    folder = sbq_runner.build_dir(build) / f"circuit_{item}"
    folder.mkdir(parents=True, exist_ok=True)
    dump = folder / "circuit_failures.jsonl"
    if dump.exists():
        dump.unlink()
    env = {"SBQ_DMAX": str(d_max), "SBQ_ENGINES": "4", "SBQ_SEED": str(seed),
           "SBQ_WINDOWS": str(windows), "SBQ_FAILURE_DUMP": str(dump)}
    env.update(extra or {})
    try:
        sbq_runner.run(
            "sbq_engine_tb", engine.engine_sources(), "test_engine_circuit",
            build, parameters={"DMax": d_max, "NumEngines": 4},
            testcase=testcase, seed=seed, extra_env=env, test_dir=folder)
    except (SystemExit, RuntimeError) as exc:
        raise AssertionError(f"circuit engine tests failed at D_MAX = "
                             f"{d_max}; failing windows in {dump}") from exc


@pytest.mark.parametrize("d_max", [3, 5, 11, 17])
def test_circuit_stimulus_model(d_max):
    """The stimulus of one D_MAX decodes in the model alone with every
    window invariant, and its slab beats fit the slab port."""
    global D_MAX, CFG, HALF, VPL
    saved = D_MAX, CFG, HALF, VPL
    kinds = set()
    try:
        D_MAX, CFG = d_max, Cfg(d_max, 4)
        HALF, VPL = CFG.HALF, CFG.VPL
        slab_t = Types(CFG)["slab_t"]
        rng = np.random.default_rng(d_max)
        for n in range(10):
            d = int(rng.choice([x for x in (3, 5, 7) if x <= d_max]))
            kind = KINDS[n % len(KINDS)]
            desc, defects, _ = circuit_window(rng, kind, d, 0.01)
            check_result(desc, defects, decode(desc, defects, d_max), d_max)
            for p in range(desc.slab_words(d_max)):
                i, jh = divmod(p, HALF)
                slab_t.pack({"plaq": {"i": i, "jh": jh},
                             "word": desc.slab[p]})
            kinds.add((kind, desc.lower_open, desc.upper_open))
        for desc, defects, _ in experiment_windows(rng, 3, 0.01):
            check_result(desc, defects, decode(desc, defects, d_max), d_max)
    finally:
        D_MAX, CFG, HALF, VPL = saved
    assert {kind for kind, _, _ in kinds} == set(KINDS), kinds


# Window counts per build: a few minutes at D_MAX 11, less at 17
BUILDS = [(3, 40), (5, 40), (11, 60), (17, 4)]
LONG_BUILDS = [(3, 200), (5, 200), (11, 300), (17, 40)]


@pytest.mark.parametrize("d_max,windows", BUILDS)
def test_engine_circuit_phen(d_max, windows):
    run_build(d_max, windows, "test_phen_windows", f"phen_{d_max}")


@pytest.mark.parametrize("d_max,windows", BUILDS)
def test_engine_circuit(d_max, windows):
    run_build(d_max, windows, CIRCUIT_TESTS, f"circuit_{d_max}")


# One dumped window again, outside CI:
#   SBQ_CIRCUIT_CASE=<failure dump> [SBQ_CIRCUIT_CASE_LINE=n] pytest -k replay
@pytest.mark.skipif(not CASE_FILE, reason="set SBQ_CIRCUIT_CASE to a dump")
def test_engine_circuit_replay():
    case = json.loads(Path(CASE_FILE).read_text().splitlines()[int(
        os.environ.get("SBQ_CIRCUIT_CASE_LINE", "0"))])
    run_build(case["d_max"], 1, "test_replay", "replay",
              extra={"SBQ_CIRCUIT_CASE": str(Path(CASE_FILE).resolve())})


@pytest.mark.skipif(not LONG, reason="long run outside CI, set SBQ_LONG")
@pytest.mark.parametrize("d_max,windows", LONG_BUILDS)
def test_engine_circuit_long(d_max, windows):
    run_build(d_max, windows, CIRCUIT_TESTS, f"long_{d_max}", seed=2)
