# =============================================================================
# test_peel.py : peeling unit against a sequential leaf-removal model
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import sbq_runner
from test_fuse import DIRS, Geometry, UnionFind

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import circuit  # noqa: E402
from model.constants import GRAPH_CIRCUIT  # noqa: E402
from model.unionfind import Descriptor, decode, make_window  # noqa: E402


# =============================================================================
# Window graph, from the engine reference, section Decoding graph of a window
# =============================================================================

class Window:
    graph = 0

    def __init__(self, geo, d, basis, layers, lower_open, upper_open):
        self.geo = geo
        self.d = d
        self.basis = basis
        self.layers = layers
        self.lower_open = lower_open
        self.upper_open = upper_open
        self.vertices = geo.vertices(d, basis, layers)

    def column(self, vtx):
        _, i, jh = vtx
        return 2 * jh + ((i % 2) if self.basis == 0 else 1 - (i % 2))

    def edge(self, vtx, code):
        """(exists, far end or None for the boundary) of an incident edge."""
        t, i, _ = vtx
        j = self.column(vtx)
        dt, di, dj = DIRS[code]
        if code == 3:
            exists = t >= 1 or self.lower_open
        elif code == 4:
            exists = t + 1 <= self.layers - 1 or self.upper_open
        else:
            exists = 0 <= i + di <= self.d and 0 <= j + dj <= self.d
        if not exists:
            return False, None
        t2, i2, j2 = t + dt, i + di, j + dj
        if 0 <= t2 < self.layers and Geometry.is_plaquette(self.d, self.basis, i2, j2):
            return True, (t2, i2, j2 >> 1)
        return True, None


def make_forest(window, defects, rng, passes):
    """Tree edges of growth-shaped fusion passes, through the union-find model."""
    geo = window.geo
    uf = UnionFind()
    for v in sorted(defects, key=geo.addr):
        uf.init(geo.addr(v))
    trees = []
    frontier = sorted(defects, key=geo.addr)
    for _ in range(passes):
        grown = []
        for x in frontier:
            for code in range(1, 7):
                exists, far = window.edge(x, code)
                if not exists or rng.random() > 0.5:
                    continue
                if uf.fuse(geo.addr(x), geo.addr(far) if far else None, far is None):
                    trees.append((x, code, far))
                if far:
                    grown.append(far)
        frontier = list(dict.fromkeys(frontier + grown))
        rng.shuffle(frontier)
    return uf, trees


def directed_forest(window, rng, count):
    """Chains to the boundary, stars and single edges, vertex-disjoint.

    A chain is peeled from its far leaf, one new leaf after the other, and
    its last edge is the boundary edge. The arms of a star reach the centre
    in consecutive cycles, so the centre becomes a leaf while a queued leaf
    still points at it. Returns the defects and the tree edges in a shuffled
    order with random orientation."""
    used = set()
    components = []

    def free_neighbours(v):
        out = []
        for code in range(1, 7):
            exists, far = window.edge(v, code)
            if exists and far and far not in used:
                out.append((code, far))
        rng.shuffle(out)
        return out

    starts = list(window.vertices)
    rng.shuffle(starts)
    for kind in [n % 3 for n in range(count)]:
        start = next((v for v in starts if v not in used), None)
        if start is None:
            break
        used.add(start)
        vertices, edges = [start], []
        if kind == 0:
            boundary = [code for code in range(1, 7)
                        if window.edge(start, code) == (True, None)]
            if boundary:
                edges.append((start, rng.choice(boundary), None))
            cur = start
            for _ in range(rng.randint(1, 8)):
                options = free_neighbours(cur)
                if not options:
                    break
                code, far = options[0]
                used.add(far)
                edges.append((cur, code, far))
                vertices.append(far)
                cur = far
        elif kind == 1:
            for code, arm in free_neighbours(start)[:rng.randint(2, 4)]:
                if arm in used:
                    continue
                used.add(arm)
                edges.append((start, code, arm))
                vertices.append(arm)
                if rng.random() < 0.5:
                    more = free_neighbours(arm)
                    if more:
                        used.add(more[0][1])
                        edges.append((arm, more[0][0], more[0][1]))
                        vertices.append(more[0][1])
        else:
            options = free_neighbours(start)
            if options:
                used.add(options[0][1])
                edges.append((start, options[0][0], options[0][1]))
                vertices.append(options[0][1])
        # an even cluster, or odd with a boundary edge, is peeled
        picks = [v for v in vertices if rng.random() < 0.5]
        if len(picks) % 2 and not any(far is None for _, _, far in edges):
            picks = picks[1:]
        components.append((picks, edges))
    defects = [v for picks, _ in components for v in picks]
    trees = [e for _, edges in components for e in edges]
    rng.shuffle(trees)
    trees = [(far, 7 - code, x) if far and rng.random() < 0.5 else (x, code, far)
             for x, code, far in trees]
    return defects, trees


def peel_model(window, uf, defects, trees):
    """Corrected edges as canonical keys, by the engine reference, section Peeling."""
    geo = window.geo
    degree, dxor = {}, {}
    defect = {v: 1 for v in defects}
    for x, code, far in trees:
        degree[x] = degree.get(x, 0) + 1
        dxor[x] = dxor.get(x, 0) ^ code
        if far:
            degree[far] = degree.get(far, 0) + 1
            dxor[far] = dxor.get(far, 0) ^ (7 - code)

    def peelable(v):
        root = uf.find(geo.addr(v))
        return not uf.parity.get(root, 0) or uf.flag.get(root, 0)

    leaves = [v for v in degree if degree[v] == 1 and peelable(v)]
    corrected = set()
    while leaves:
        u = leaves.pop()
        if degree[u] != 1:
            continue
        code = dxor[u]
        _, y = window.edge(u, code)
        if defect.get(u, 0):
            corrected.add(edge_key(u, code, y))
            defect[u] = 0
            if y:
                defect[y] = defect.get(y, 0) ^ 1
        degree[u] = 0
        dxor[u] = 0
        if y:
            degree[y] -= 1
            dxor[y] ^= 7 - code
            if degree[y] == 1:
                leaves.append(y)
    for v in degree:
        if peelable(v):
            assert not defect.get(v, 0), "model left a defect in a peelable cluster"
    return corrected


def edge_key(u, code, y):
    if y is None:
        return (u, code, None)
    return min((u, code, y), (y, 7 - code, u))


# =============================================================================
# Bench
# =============================================================================

class PeelBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.geo = Geometry(int(os.environ.get("SBQ_DMAX", "11")))
        self.corrections = []
        self.raw = []
        self.uf = None
        self.find_latency = (3, 6)
        self.ready_rate = 1.0

    async def start(self):
        dut = self.dut
        for name in ("clear_next_i", "tag_i", "scrub_valid_i", "scrub_addr_i", "graph_i", "d_i",
                     "basis_i",
                     "layers_i", "lower_open_i", "upper_open_i", "init_valid_i", "init_vtx_i",
                     "tree_valid_i", "tree_x_i", "tree_dir_i", "tree_far_i",
                     "tree_far_boundary_i", "start_i", "pfind_ready_i", "pfind_rsp_valid_i",
                     "pfind_rsp_parity_i", "pfind_rsp_flag_i"):
            getattr(dut, name).value = 0
        await sbq_runner.pre_reset(dut)
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.find_responder())
        await FallingEdge(dut.clk_i)

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.corr_valid_o.value):
                x = self.geo.unpack(int(dut.corr_x_o.value))
                code = int(dut.corr_dir_o.value)
                far = None if int(dut.corr_far_boundary_o.value) else \
                    self.geo.unpack(int(dut.corr_far_o.value))
                self.raw.append((x, code, far))
                if not int(dut.graph_i.value):
                    self.corrections.append(edge_key(x, code, far))

    async def find_responder(self):
        """Root lookups of the fusion unit: in order, three cycles or more after
        the lookup, as the fusion unit answers."""
        dut = self.dut
        pending = []
        cycle = 0
        while True:
            await FallingEdge(dut.clk_i)
            cycle += 1
            ready = 1 if self.rng.random() < self.ready_rate else 0
            dut.pfind_rsp_valid_i.value = 0
            if pending and pending[0][0] <= cycle:
                _, parity, flag = pending.pop(0)
                dut.pfind_rsp_valid_i.value = 1
                dut.pfind_rsp_parity_i.value = parity
                dut.pfind_rsp_flag_i.value = flag
            dut.pfind_ready_i.value = ready
            await ReadOnly()
            if ready and int(dut.pfind_valid_o.value) and self.uf is not None:
                vtx = self.geo.unpack(int(dut.pfind_vtx_o.value))
                root = self.uf.find(self.geo.addr(vtx))
                due = max(cycle + self.rng.randint(*self.find_latency),
                          pending[-1][0] + 1 if pending else 0)
                pending.append((due, self.uf.parity.get(root, 0), self.uf.flag.get(root, 0)))

    async def scrub_all(self, tag):
        dut = self.dut
        dut.tag_i.value = tag
        for addr in range(self.geo.depth):
            dut.scrub_valid_i.value = 1
            dut.scrub_addr_i.value = addr
            await FallingEdge(dut.clk_i)
        dut.scrub_valid_i.value = 0

    async def run_window(self, tag, window, defects, uf, trees, gap=0.0):
        """Load, build, peel; returns the corrections and the peel cycles."""
        dut = self.dut
        geo = self.geo
        # the unit registers the clear, so it is given a cycle ahead
        dut.clear_next_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.clear_next_i.value = 0
        dut.tag_i.value = tag
        dut.graph_i.value = window.graph
        dut.d_i.value = window.d
        dut.basis_i.value = window.basis
        dut.layers_i.value = window.layers
        dut.lower_open_i.value = window.lower_open
        dut.upper_open_i.value = window.upper_open
        await FallingEdge(dut.clk_i)
        for v in sorted(defects, key=geo.addr):
            dut.init_valid_i.value = 1
            dut.init_vtx_i.value = geo.pack(v)
            await FallingEdge(dut.clk_i)
        dut.init_valid_i.value = 0
        await FallingEdge(dut.clk_i)
        for x, code, far in trees:
            while gap and self.rng.random() < gap:
                dut.tree_valid_i.value = 0
                await FallingEdge(dut.clk_i)
            dut.tree_valid_i.value = 1
            dut.tree_x_i.value = geo.pack(x)
            dut.tree_dir_i.value = code
            dut.tree_far_i.value = geo.pack(far) if far else 0
            dut.tree_far_boundary_i.value = 0 if far else 1
            await FallingEdge(dut.clk_i)
        dut.tree_valid_i.value = 0
        await ReadOnly()
        assert int(dut.tree_count_o.value) == len(trees), "tree count"
        await FallingEdge(dut.clk_i)
        self.uf = uf
        self.corrections = []
        self.raw = []
        dut.start_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 0
        cycles = 1
        while True:
            await ReadOnly()
            done = int(dut.done_o.value)
            await FallingEdge(dut.clk_i)
            cycles += 1
            if done:
                break
            assert cycles < 40 * len(trees) + 200, "peeling never finished"
        await FallingEdge(dut.clk_i)
        return list(self.corrections), cycles


async def check_windows(bench, count, gap=0.0, tag_base=1):
    rng = bench.rng
    total_trees = 0
    total_cycles = 0
    for w in range(count):
        d = rng.choice(list(range(3, bench.geo.d_max + 1, 2)))
        layers = rng.randint(1, min(bench.geo.layers_max, 3 * d))
        window = Window(bench.geo, d, rng.randint(0, 1), layers, rng.randint(0, 1),
                        rng.randint(0, 1))
        defects = rng.sample(window.vertices, max(1, len(window.vertices) // rng.choice([4, 8, 16])))
        uf, trees = make_forest(window, defects, rng, rng.randint(1, 4))
        expected = peel_model(window, uf, defects, trees)
        got, cycles = await bench.run_window((tag_base + w) % 32, window, defects, uf, trees,
                                             gap)
        assert len(got) == len(set(got)), "an edge was corrected twice"
        assert set(got) == expected, \
            f"window {w}: {len(got)} corrections against {len(expected)}"
        bench.dut._log.info("window %d: d %d, %d layers, %d tree edges, %d corrections, %d cycles", w, d, layers, len(trees), len(expected), cycles)
        total_trees += len(trees)
        total_cycles += cycles
    return total_trees, total_cycles


# =============================================================================
# Circuit-level windows, tree edges and corrections from the reference model
# =============================================================================

class CircuitCase:
    """A circuit-level window decoded by the model, in the bench's terms."""

    graph = GRAPH_CIRCUIT

    def __init__(self, geo, rng, d, basis, layers, lower_open, upper_open, rate):
        self.geo = geo
        self.d = d
        self.basis = basis
        self.layers = layers
        self.lower_open = lower_open
        self.upper_open = upper_open
        weights = [rng.choice([1, 2, 2, 3, 4]) for _ in range(geo.vpl * circuit.WORD_FIELDS)]
        slab = tuple(circuit.slab_word({f: weights[p * circuit.WORD_FIELDS + f]
                                        for f in range(circuit.WORD_FIELDS)})
                     for p in range(geo.vpl))
        self.desc = Descriptor(basis=basis, d=d, layers=layers, lower_open=lower_open,
                               upper_open=upper_open, space_lo=0, space_hi=layers - 1,
                               time_lo=0, time_hi=layers, limit=65535,
                               graph=GRAPH_CIRCUIT, slab=slab)
        self.window = make_window(self.desc, geo.d_max)
        vertices = [(t, p) for t in range(layers) for p in self.window.geo.plaq_p]
        self.defects = sorted(v for v in vertices if rng.random() < rate)
        self.result = decode(self.desc, self.defects, geo.d_max)

    def vtx(self, v):
        t, p = divmod(v, self.geo.vpl)
        return (t, p // self.geo.half, p % self.geo.half)

    def trees(self, rng):
        """Tree edges of the model in fusion order, some seen from the far end."""
        out = []
        for x, code in self.result.tree_edges:
            far = self.window.edge_in_direction(x, code)[3]
            if far is not None and rng.random() < 0.5:
                out.append((self.vtx(far), code ^ circuit.SENSE, self.vtx(x)))
            else:
                out.append((self.vtx(x), code, None if far is None else self.vtx(far)))
        return out

    def roots(self):
        return ModelRoots(self.result)

    def defects_vtx(self):
        """Loaded defects after the masks, as the unit's vertices."""
        return [self.vtx(v) for v in sorted(self.result.defects)]

    def expected(self):
        return {c.key() for c in self.result.corrections}

    def seen(self, raw):
        """Corrected edges of the unit as (owner layer, p, slot)."""
        out = []
        for x, code, far in raw:
            v = self.geo.addr(x)
            entry = self.window.edge_in_direction(v, code)
            assert (entry[3] is None) == (far is None), f"far end of {x} in code {code}"
            if far is not None:
                assert entry[3] == self.geo.addr(far), f"far end of {x} in code {code}"
            out.append((entry[4], entry[5], entry[6]))
        return out


class ModelRoots:
    """Final roots of the model for the lookup responder."""

    def __init__(self, result):
        self.root_of = result.root_of
        self.parity = result.root_parity
        self.flag = result.root_flag

    def find(self, addr):
        return self.root_of.get(addr, addr)


async def check_circuit_windows(bench, count, tag_base, rates=(0.01, 0.03, 0.08)):
    rng = bench.rng
    total_trees = 0
    total_cycles = 0
    for w in range(count):
        d = rng.choice(list(range(3, bench.geo.d_max + 1, 2)))
        layers = rng.randint(1, min(bench.geo.layers_max, 3 * d, 12))
        case = CircuitCase(bench.geo, rng, d, rng.randint(0, 1), layers, rng.randint(0, 1),
                           rng.randint(0, 1), rng.choice(rates))
        trees = case.trees(rng)
        if rng.random() < 0.5:
            rng.shuffle(trees)
        got, cycles = await bench.run_window((tag_base + w) % 32, case, case.defects_vtx(),
                                             case.roots(), trees)
        seen = case.seen(bench.raw)
        expected = case.expected()
        assert len(seen) == len(set(seen)), f"window {w}: an edge was corrected twice"
        assert set(seen) == expected, \
            f"window {w} (d {d}, basis {case.basis}, {layers} layers, open " \
            f"{case.lower_open}{case.upper_open}): missing {sorted(expected - set(seen))}, " \
            f"extra {sorted(set(seen) - expected)}"
        bench.dut._log.info("circuit window %d: d %d, %d layers, %d tree edges, "
                            "%d corrections, %d cycles", w, d, layers, len(trees),
                            len(expected), cycles)
        total_trees += len(trees)
        total_cycles += cycles
    return total_trees, total_cycles


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_random_forests(dut):
    """Forests of growth-shaped passes, with lookup back-pressure and gaps."""
    bench = PeelBench(dut, 21)
    await bench.start()
    await bench.scrub_all(0)
    bench.ready_rate = 0.7
    bench.find_latency = (3, 9)
    await check_windows(bench, 6, gap=0.3)


@cocotb.test()
async def test_chain_rate(dut):
    """Peeling cost against four cycles per tree edge, lookups at full rate."""
    bench = PeelBench(dut, 22)
    await bench.start()
    await bench.scrub_all(0)
    bench.ready_rate = 1.0
    bench.find_latency = (4, 4)
    trees, cycles = await check_windows(bench, 4, tag_base=3)
    dut._log.info("peeling: %d tree edges in %d cycles", trees, cycles)
    assert cycles <= 4 * trees + 32 * 4, "peeling slower than its cost"


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset while tree edges arrive, then a scrub and a clean window."""
    bench = PeelBench(dut, 23)
    await bench.start()
    await bench.scrub_all(0)
    rng = bench.rng
    window = Window(bench.geo, 3, 0, 3, 1, 1)
    defects = rng.sample(window.vertices, 4)
    uf, trees = make_forest(window, defects, rng, 3)
    dut.clear_next_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.clear_next_i.value = 0
    dut.tag_i.value = 1
    await FallingEdge(dut.clk_i)
    for x, code, far in trees[:3]:
        dut.tree_valid_i.value = 1
        dut.tree_x_i.value = bench.geo.pack(x)
        dut.tree_dir_i.value = code
        dut.tree_far_i.value = bench.geo.pack(far) if far else 0
        dut.tree_far_boundary_i.value = 0 if far else 1
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    dut.tree_valid_i.value = 0
    await ClockCycles(dut.clk_i, 2)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.tree_count_o.value) == 0 and int(dut.done_o.value) == 0
    await FallingEdge(dut.clk_i)
    await bench.scrub_all(2)
    await check_windows(bench, 2, tag_base=2)


@cocotb.test()
async def test_chains_to_boundary(dut):
    """Paths peeled leaf after leaf into the boundary, stars and pairs."""
    bench = PeelBench(dut, 24)
    await bench.start()
    await bench.scrub_all(0)
    rng = bench.rng
    for w in range(8):
        d = bench.geo.d_max if w % 2 else min(bench.geo.d_max, 5)
        layers = rng.randint(1, min(bench.geo.layers_max, 4))
        window = Window(bench.geo, d, rng.randint(0, 1), layers, rng.randint(0, 1),
                        rng.randint(0, 1))
        defects, trees = directed_forest(window, rng, rng.randint(3, 12))
        if not trees:
            continue
        uf = UnionFind()
        for v in sorted(defects, key=bench.geo.addr):
            uf.init(bench.geo.addr(v))
        for x, code, far in trees:
            assert uf.fuse(bench.geo.addr(x), bench.geo.addr(far) if far else None,
                           far is None), "a directed edge closed a cycle"
        expected = peel_model(window, uf, defects, trees)
        # lookups at full rate leave the peel pipeline no slack
        bench.ready_rate = 1.0 if w < 4 else 0.6
        bench.find_latency = (3, 3) if w < 4 else (3, 7)
        got, _ = await bench.run_window(5 + w, window, defects, uf, trees)
        assert len(got) == len(set(got)), "an edge was corrected twice"
        assert set(got) == expected, \
            f"window {w}: missing {sorted(expected - set(got))}, extra {sorted(set(got) - expected)}"


@cocotb.test()
async def test_circuit_forests(dut):
    """Circuit-level windows: the model's tree edges against its corrections."""
    bench = PeelBench(dut, 25)
    await bench.start()
    await bench.scrub_all(0)
    bench.ready_rate = 0.7
    bench.find_latency = (3, 9)
    await check_circuit_windows(bench, 8, tag_base=7)


@cocotb.test()
async def test_circuit_chain_rate(dut):
    """Circuit-level peeling cost against four cycles per tree edge."""
    bench = PeelBench(dut, 26)
    await bench.start()
    await bench.scrub_all(0)
    bench.ready_rate = 1.0
    bench.find_latency = (4, 4)
    trees, cycles = await check_circuit_windows(bench, 6, tag_base=11, rates=(0.01, 0.02))
    dut._log.info("circuit peeling: %d tree edges in %d cycles", trees, cycles)
    assert cycles <= 4 * trees + 32 * 6, "peeling slower than its cost"


# =============================================================================
# pytest entry points, one per build
# =============================================================================

SOURCES = [
    str(sbq_runner.RTL / "sbq_pkg.sv"),
    str(sbq_runner.RTL / "sbq_ram_1r1w.sv"),
    str(sbq_runner.RTL / "sbq_fifo.sv"),
    str(sbq_runner.RTL / "sbq_edge_geo.sv"),
    str(sbq_runner.RTL / "sbq_peel.sv"),
    str(sbq_runner.TB / "sbq_peel_tb.sv"),
]


@pytest.mark.parametrize("d_max", [3, 11])
def test_peel(d_max):
    sbq_runner.run(
        toplevel="sbq_peel_tb",
        sources=SOURCES,
        test_module="test_peel",
        build_name=f"peel_d{d_max}",
        parameters={"DMax": d_max, "NumEngines": 4},
        extra_env={"SBQ_DMAX": str(d_max)},
    )
