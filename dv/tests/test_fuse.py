# =============================================================================
# test_fuse.py : fusion unit against a sequential union-find model
# =============================================================================

import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import sbq_runner

TAG_W = 5
MASK32 = 0xFFFF_FFFF

# direction codes of the engine reference, section Incident edges
DIRS = {1: (0, -1, -1), 2: (0, -1, 1), 3: (-1, 0, 0), 4: (1, 0, 0), 5: (0, 1, -1), 6: (0, 1, 1)}


def clog2(value):
    return 1 if value <= 1 else (value - 1).bit_length()


# =============================================================================
# Geometry, from the engine reference, section Code geometry
# =============================================================================

class Geometry:
    def __init__(self, d_max):
        self.d_max = d_max
        self.half = (d_max + 1) // 2
        self.vpl = ((d_max + 1) ** 2 + 1) // 2
        self.layers_max = 3 * d_max
        self.row_w = clog2(d_max + 1)
        self.col_w = clog2(self.half)
        self.layer_w = clog2(self.layers_max + 2)
        self.depth = (self.layers_max + 1) * self.vpl
        self.defect_w = clog2(self.layers_max * (d_max * d_max - 1) // 2 + 1)

    def pack(self, vtx):
        t, i, jh = vtx
        return (t << (self.row_w + self.col_w)) | (i << self.col_w) | jh

    def unpack(self, word):
        jh = word & ((1 << self.col_w) - 1)
        i = (word >> self.col_w) & ((1 << self.row_w) - 1)
        t = word >> (self.row_w + self.col_w)
        return (t, i, jh)

    def addr(self, vtx):
        t, i, jh = vtx
        return t * self.vpl + i * self.half + jh

    @staticmethod
    def is_plaquette(d, basis, i, j):
        if not (0 <= i <= d and 0 <= j <= d):
            return False
        if basis == 0:
            if (i + j) % 2:
                return False
            if i == 0:
                return j % 2 == 0 and 2 <= j <= d - 1
            if i == d:
                return j % 2 == 1 and 1 <= j <= d - 2
            return 1 <= j <= d - 1
        if (i + j) % 2 == 0:
            return False
        return 1 <= i <= d - 1

    def vertices(self, d, basis, layers):
        out = []
        for t in range(layers):
            for i in range(d + 1):
                for j in range(d + 1):
                    if self.is_plaquette(d, basis, i, j):
                        out.append((t, i, j >> 1))
        return out

    def neighbour(self, d, basis, layers, vtx, code):
        """Far end of an incident edge: a real vertex or None for the boundary."""
        t, i, jh = vtx
        j = 2 * jh + ((i % 2) if basis == 0 else 1 - (i % 2))
        dt, di, dj = DIRS[code]
        t2, i2, j2 = t + dt, i + di, j + dj
        if 0 <= t2 < layers and self.is_plaquette(d, basis, i2, j2):
            return (t2, i2, j2 >> 1)
        return None


# =============================================================================
# Reference union-find, from the engine reference, section Fusion pass
# =============================================================================

class UnionFind:
    def __init__(self):
        self.parent = {}
        self.size = {}
        self.height = {}
        self.parity = {}
        self.flag = {}
        self.entries = []
        self.defects = set()
        self.odd = 0
        self.check = 0

    def find(self, v):
        while self.parent.get(v, v) != v:
            v = self.parent[v]
        return v

    def _odd(self, r):
        return 1 if self.parity.get(r, 0) and not self.flag.get(r, 0) else 0

    def init(self, v):
        self.defects.add(v)
        self.parity[v] = 1
        self.odd += 1

    def fuse(self, x, far, far_boundary):
        """Process one queue entry; True when it is a tree edge. The links
        charged to the entry (the heights of its roots) and the height of a
        merged root go to self.entries."""
        if far_boundary:
            r = self.find(x)
            self.entries.append((self.height.get(r, 0), 0))
            if self.flag.get(r, 0):
                return False
            self.odd -= self._odd(r)
            self.flag[r] = 1
            return True
        a, b = self.find(x), self.find(far)
        links = self.height.get(a, 0) + self.height.get(b, 0)
        if a == b:
            self.entries.append((links, 0))
            return False
        fa, fb = self.flag.get(a, 0), self.flag.get(b, 0)
        sa, sb = self.size.get(a, 1), self.size.get(b, 1)
        tree = not (fa and fb)
        winner, loser = (a, b) if (sa > sb or (sa == sb and a < b)) else (b, a)
        self.odd -= self._odd(a) + self._odd(b)
        self.parent[loser] = winner
        self.size[winner] = sa + sb
        self.height[winner] = max(self.height.get(winner, 0),
                                  self.height.get(loser, 0) + 1)
        self.entries.append((links, self.height[winner]))
        self.parity[winner] = self.parity.get(a, 0) ^ self.parity.get(b, 0)
        self.flag[winner] = fa | fb
        self.odd += self._odd(winner)
        self.check = (((self.check << 1) | (self.check >> 31)) & MASK32) ^ \
            (((winner & 0xFFFF) << 16) | (loser & 0xFFFF))
        return tree

    def check_invariants(self, addresses):
        """Root parity is the XOR of the cluster's defects; odd counts odd roots."""
        members = {}
        for v in addresses:
            members.setdefault(self.find(v), []).append(v)
        odd = 0
        for root, cluster in members.items():
            parity = sum(1 for v in cluster if v in self.defects) % 2
            assert self.parity.get(root, 0) == parity, f"model parity of root {root}"
            odd += self._odd(root)
        assert odd == self.odd, "model odd count"


# =============================================================================
# Bench
# =============================================================================

class FuseBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.geo = Geometry(int(os.environ.get("SBQ_DMAX", "11")))
        self.tag = 0
        self.trees = []
        self.responses = []
        self.entries = []
        self.cycle = 0

    async def start(self):
        dut = self.dut
        self.idle_inputs()
        await sbq_runner.pre_reset(dut)
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.monitor())
        await self.cycles(2)

    def idle_inputs(self):
        dut = self.dut
        for name in ("clear_next_i", "flush_next_i", "scrub_valid_i", "init_valid_i",
                     "find_valid_i", "fuse_valid_i", "fuse_far_boundary_i",
                     "entry_hold_i"):
            getattr(dut, name).value = 0
        for name in ("tag_i", "scrub_addr_i", "init_vtx_i", "find_vtx_i", "fuse_x_i",
                     "fuse_dir_i", "fuse_far_i"):
            getattr(dut, name).value = 0

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            if int(dut.rst_ni.value) == 0:
                continue
            if int(dut.tree_valid_o.value):
                self.trees.append((int(dut.tree_x_o.value), int(dut.tree_dir_o.value),
                                   int(dut.tree_far_o.value), int(dut.tree_far_boundary_o.value)))
            if int(dut.find_rsp_valid_o.value):
                self.responses.append((int(dut.find_rsp_root_o.value),
                                       int(dut.find_rsp_parity_o.value),
                                       int(dut.find_rsp_flag_o.value),
                                       int(dut.find_rsp_height_o.value)))
            if int(dut.entry_valid_o.value):
                self.entries.append((int(dut.entry_links_o.value),
                                     int(dut.entry_height_o.value)))

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    async def scrub_all(self, tag):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.tag_i.value = tag
        for addr in range(self.geo.depth):
            dut.scrub_valid_i.value = 1
            dut.scrub_addr_i.value = addr
            await FallingEdge(dut.clk_i)
        dut.scrub_valid_i.value = 0

    async def new_window(self, tag, defects):
        """Clear with a new tag and load the defects in ascending order."""
        dut = self.dut
        self.tag = tag
        # the unit registers the clear, so it is given a cycle ahead
        await FallingEdge(dut.clk_i)
        dut.clear_next_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.clear_next_i.value = 0
        dut.tag_i.value = tag
        await FallingEdge(dut.clk_i)
        model = UnionFind()
        for vtx in sorted(defects, key=self.geo.addr):
            dut.init_valid_i.value = 1
            dut.init_vtx_i.value = self.geo.pack(vtx)
            model.init(self.geo.addr(vtx))
            await FallingEdge(dut.clk_i)
        dut.init_valid_i.value = 0
        self.trees = []
        self.entries = []
        return model

    async def wait_idle(self, limit=20000):
        dut = self.dut
        for _ in range(limit):
            await ReadOnly()
            idle = int(dut.fuse_idle_o.value)
            await FallingEdge(dut.clk_i)
            if idle:
                return
        raise AssertionError("fusion unit never went idle")

    async def fusion_pass(self, model, entries, gap=0.0):
        """Drive the queue, then compare tree edges, odd and check."""
        dut = self.dut
        expected = []
        start = self.cycle
        first = len(self.trees)
        first_entry = len(self.entries)
        model_entry = len(model.entries)
        for x, code, far in entries:
            while gap and self.rng.random() < gap:
                dut.fuse_valid_i.value = 0
                await FallingEdge(dut.clk_i)
            dut.fuse_valid_i.value = 1
            dut.fuse_x_i.value = self.geo.pack(x)
            dut.fuse_dir_i.value = code
            dut.fuse_far_i.value = self.geo.pack(far) if far else 0
            dut.fuse_far_boundary_i.value = 0 if far else 1
            while True:
                await ReadOnly()
                ready = int(dut.fuse_ready_o.value)
                await FallingEdge(dut.clk_i)
                if ready:
                    break
            if model.fuse(self.geo.addr(x), self.geo.addr(far) if far else None, far is None):
                expected.append((self.geo.pack(x), code, self.geo.pack(far) if far else 0,
                                 0 if far else 1))
        dut.fuse_valid_i.value = 0
        await self.wait_idle()
        cycles = self.cycle - start
        got = self.trees[first:]
        assert got == expected, f"tree edges differ: {len(got)} against {len(expected)}"
        got = self.entries[first_entry:]
        want = model.entries[model_entry:]
        assert got == want, \
            f"entry links and heights differ: {got[:8]} against {want[:8]}"
        assert int(dut.odd_o.value) == model.odd, "odd count"
        assert int(dut.fuse_check_o.value) == model.check, "fusion checksum"
        return cycles

    async def find_all(self, model, vertices, gap=0.0):
        """Look up every vertex and compare root, parity and flag."""
        dut = self.dut
        order = list(vertices)
        self.rng.shuffle(order)
        first = len(self.responses)
        start = self.cycle
        for vtx in order:
            while gap and self.rng.random() < gap:
                dut.find_valid_i.value = 0
                await FallingEdge(dut.clk_i)
            dut.find_valid_i.value = 1
            dut.find_vtx_i.value = self.geo.pack(vtx)
            while True:
                await ReadOnly()
                ready = int(dut.find_ready_o.value)
                await FallingEdge(dut.clk_i)
                if ready:
                    break
        dut.find_valid_i.value = 0
        await self.wait_idle()
        cycles = self.cycle - start
        got = self.responses[first:]
        assert len(got) == len(order), "find response count"
        for vtx, (root, parity, flag, height) in zip(order, got):
            addr = self.geo.addr(vtx)
            want = model.find(addr)
            assert root == want, f"root of {vtx}"
            assert height == model.height.get(want, 0), f"height of {vtx}"
            assert parity == model.parity.get(want, 0), f"parity of {vtx}"
            assert flag == model.flag.get(want, 0), f"flag of {vtx}"
        return cycles


def growth_entries(bench, d, basis, layers, frontier, rng):
    """Fusion entries in the shape a growth pass makes: per vertex, its edges in order."""
    entries = []
    for x in frontier:
        for code in range(1, 7):
            if rng.random() < 0.45:
                far = bench.geo.neighbour(d, basis, layers, x, code)
                if far is None and code in (3, 4) and rng.random() < 0.5:
                    continue
                entries.append((x, code, far))
    return entries


def random_entries(vertices, count, rng, boundary=0.1):
    """Entries between arbitrary vertices, for long chains and many hazards."""
    entries = []
    x = rng.choice(vertices)
    for _ in range(count):
        if rng.random() < 0.4:
            x = rng.choice(vertices)
        far = None if rng.random() < boundary else rng.choice(vertices)
        entries.append((x, rng.randint(1, 6), far))
    return entries


def window_shape(bench, rng):
    d_max = bench.geo.d_max
    d = rng.choice([v for v in range(3, d_max + 1, 2)])
    layers = rng.randint(1, min(bench.geo.layers_max, 3 * d))
    return d, rng.randint(0, 1), layers


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_growth_shaped_passes(dut):
    """Windows of growth-shaped passes with back-pressure, checked after each pass."""
    bench = FuseBench(dut, 11)
    await bench.start()
    await bench.scrub_all(0)
    rng = bench.rng
    for window in range(4):
        d, basis, layers = window_shape(bench, rng)
        vertices = bench.geo.vertices(d, basis, layers)
        defects = rng.sample(vertices, max(1, len(vertices) // 8))
        model = await bench.new_window((window + 1) % 32, defects)
        frontier = list(sorted(defects, key=bench.geo.addr))
        for _ in range(5):
            entries = growth_entries(bench, d, basis, layers, frontier, rng)
            await bench.fusion_pass(model, entries, gap=0.2)
            model.check_invariants([bench.geo.addr(v) for v in vertices])
            await bench.find_all(model, rng.sample(vertices, min(len(vertices), 80)), gap=0.2)
            grown = {e[2] for e in entries if e[2] is not None}
            frontier = list(dict.fromkeys(frontier + sorted(grown, key=bench.geo.addr)))
            rng.shuffle(frontier)
            frontier = frontier[:200]
        await bench.find_all(model, vertices)


@cocotb.test()
async def test_random_unions(dut):
    """Arbitrary unions for deep trees, every vertex looked up after each pass."""
    bench = FuseBench(dut, 12)
    await bench.start()
    await bench.scrub_all(7)
    rng = bench.rng
    for window in range(3):
        d = min(bench.geo.d_max, 5)
        layers = rng.randint(2, 6)
        vertices = bench.geo.vertices(d, 1, layers)
        defects = rng.sample(vertices, len(vertices) // 3)
        model = await bench.new_window(8 + window, defects)
        for _ in range(4):
            entries = random_entries(vertices, 60, rng)
            await bench.fusion_pass(model, entries, gap=0.1 * window)
            model.check_invariants([bench.geo.addr(v) for v in vertices])
            await bench.find_all(model, vertices, gap=0.1 * window)


@cocotb.test()
async def test_stale_tag_and_scrub(dut):
    """Entries of an older window read as reset; a reused tag is safe after a scrub."""
    bench = FuseBench(dut, 13)
    await bench.start()
    await bench.scrub_all(3)
    rng = bench.rng
    d = min(bench.geo.d_max, 5)
    vertices = bench.geo.vertices(d, 0, 4)
    for tag in (3, 4, 3):
        if tag == 3 and bench.tag == 4:
            await bench.scrub_all(3)
        defects = rng.sample(vertices, len(vertices) // 4)
        model = await bench.new_window(tag, defects)
        await bench.fusion_pass(model, random_entries(vertices, 80, rng))
        await bench.find_all(model, vertices)


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset in the middle of a pass, then a scrub and a clean window."""
    bench = FuseBench(dut, 14)
    await bench.start()
    await bench.scrub_all(1)
    rng = bench.rng
    d = min(bench.geo.d_max, 5)
    vertices = bench.geo.vertices(d, 0, 5)
    await bench.new_window(1, rng.sample(vertices, 10))
    for x, code, far in random_entries(vertices, 30, rng):
        dut.fuse_valid_i.value = 1
        dut.fuse_x_i.value = bench.geo.pack(x)
        dut.fuse_dir_i.value = code
        dut.fuse_far_i.value = bench.geo.pack(far) if far else 0
        dut.fuse_far_boundary_i.value = 0 if far else 1
        while True:
            await ReadOnly()
            ready = int(dut.fuse_ready_o.value)
            await FallingEdge(dut.clk_i)
            if ready:
                break
    dut.rst_ni.value = 0
    bench.idle_inputs()
    await bench.cycles(3)
    dut.rst_ni.value = 1
    await bench.cycles(1)
    await ReadOnly()
    assert int(dut.fuse_idle_o.value) == 1, "idle after reset"
    assert int(dut.odd_o.value) == 0 and int(dut.fuse_check_o.value) == 0
    await FallingEdge(dut.clk_i)
    await bench.scrub_all(2)
    model = await bench.new_window(2, rng.sample(vertices, 12))
    await bench.fusion_pass(model, random_entries(vertices, 60, rng))
    await bench.find_all(model, vertices)


@cocotb.test()
async def test_quiet_in_reset(dut):
    """No tree edge or find answer while reset is held or in the cycle after it."""
    bench = FuseBench(dut, 16)
    await bench.start()
    await bench.scrub_all(4)
    rng = bench.rng
    d = min(bench.geo.d_max, 5)
    vertices = bench.geo.vertices(d, 1, 4)
    for hold in (1, 3):
        await bench.new_window(4, rng.sample(vertices, 12))
        for x, code, far in random_entries(vertices, 20, rng, boundary=0.3):
            dut.fuse_valid_i.value = 1
            dut.fuse_x_i.value = bench.geo.pack(x)
            dut.fuse_dir_i.value = code
            dut.fuse_far_i.value = bench.geo.pack(far) if far else 0
            dut.fuse_far_boundary_i.value = 0 if far else 1
            while True:
                await ReadOnly()
                ready = int(dut.fuse_ready_o.value)
                await FallingEdge(dut.clk_i)
                if ready:
                    break
        dut.rst_ni.value = 0
        bench.idle_inputs()
        for cycle in range(hold + 1):
            if cycle == hold:
                dut.rst_ni.value = 1
            await ReadOnly()
            where = "after the reset" if cycle == hold else "in reset"
            assert int(dut.tree_valid_o.value) == 0, f"tree edge {where}"
            assert int(dut.find_rsp_valid_o.value) == 0, f"find answer {where}"
            assert int(dut.fuse_idle_o.value) == 1, f"busy {where}"
            await FallingEdge(dut.clk_i)
        await bench.scrub_all(4)


@cocotb.test()
async def test_throughput(dut):
    """Back-to-back queue entries and finds against the fusion cost of two cycles."""
    bench = FuseBench(dut, 15)
    await bench.start()
    await bench.scrub_all(5)
    rng = bench.rng
    d = bench.geo.d_max
    # at most 18 layers keeps the run short on the largest builds
    layers = min(bench.geo.layers_max, 3 * d, 18)
    vertices = bench.geo.vertices(d, 0, layers)
    defects = rng.sample(vertices, max(2, len(vertices) // 10))
    model = await bench.new_window(6, defects)
    frontier = sorted(defects, key=bench.geo.addr)
    total_entries = 0
    total_cycles = 0
    for _ in range(4):
        entries = growth_entries(bench, d, 0, layers, frontier, rng)
        total_entries += len(entries)
        total_cycles += await bench.fusion_pass(model, entries)
        grown = sorted({e[2] for e in entries if e[2] is not None}, key=bench.geo.addr)
        frontier = list(dict.fromkeys(frontier + grown))
    find_cycles = await bench.find_all(model, vertices)
    dut._log.info("fusion: %d entries in %d cycles, finds: %d in %d cycles",
                  total_entries, total_cycles, len(vertices), find_cycles)
    assert total_cycles <= 2 * total_entries + 16 * 4, "fusion slower than two cycles per entry"
    assert find_cycles <= 2 * len(vertices) + 16, "finds slower than two cycles each"


@cocotb.test()
async def test_finds_among_unions(dut):
    """Finds queued between fusion entries see every union ahead of them, also
    while path compression and root updates meet their reads."""
    bench = FuseBench(dut, 17)
    await bench.start()
    await bench.scrub_all(9)
    rng = bench.rng
    d = min(bench.geo.d_max, 5)
    for window in range(int(os.environ.get("SBQ_FUSE_WINDOWS", "40"))):
        layers = rng.randint(2, 6)
        vertices = bench.geo.vertices(d, window % 2, layers)
        defects = rng.sample(vertices, len(vertices) // 3)
        # a tag comes round again only after a scrub, as in the engine
        if window and (10 + window) % 32 == 10:
            await bench.scrub_all(9)
        model = await bench.new_window((10 + window) % 32, defects)
        items = []
        for x, code, far in random_entries(vertices, 150, rng):
            if rng.random() < 0.5:
                items.append(("find", x if rng.random() < 0.5 else rng.choice(vertices)))
            else:
                items.append(("fuse", x, code, far))
        await drive_mixed(bench, model, items, gap=0.1 * (window % 3))


async def drive_mixed(bench, model, items, gap=0.0):
    """Drive finds and fusion entries in the order given, then compare the
    tree edges, every find answer, odd and the checksum."""
    dut = bench.dut
    rng = bench.rng
    first_tree = len(bench.trees)
    first_rsp = len(bench.responses)
    first_entry = len(bench.entries)
    model_entry = len(model.entries)
    expected_trees = []
    expected_rsp = []
    for item in items:
        while gap and rng.random() < gap:
            dut.fuse_valid_i.value = 0
            dut.find_valid_i.value = 0
            await FallingEdge(dut.clk_i)
        if item[0] == "find":
            vtx = item[1]
            dut.fuse_valid_i.value = 0
            dut.find_valid_i.value = 1
            dut.find_vtx_i.value = bench.geo.pack(vtx)
            port = "find_ready_o"
            root = model.find(bench.geo.addr(vtx))
            expected_rsp.append((vtx, root, model.parity.get(root, 0),
                                 model.flag.get(root, 0),
                                 model.height.get(root, 0)))
        else:
            _, x, code, far = item
            dut.find_valid_i.value = 0
            dut.fuse_valid_i.value = 1
            dut.fuse_x_i.value = bench.geo.pack(x)
            dut.fuse_dir_i.value = code
            dut.fuse_far_i.value = bench.geo.pack(far) if far else 0
            dut.fuse_far_boundary_i.value = 0 if far else 1
            port = "fuse_ready_o"
            if model.fuse(bench.geo.addr(x),
                          bench.geo.addr(far) if far else None, far is None):
                expected_trees.append((bench.geo.pack(x), code,
                                       bench.geo.pack(far) if far else 0,
                                       0 if far else 1))
        while True:
            await ReadOnly()
            ready = int(getattr(dut, port).value)
            await FallingEdge(dut.clk_i)
            if ready:
                break
    dut.fuse_valid_i.value = 0
    dut.find_valid_i.value = 0
    await bench.wait_idle()
    assert bench.trees[first_tree:] == expected_trees, "tree edges differ"
    got = bench.responses[first_rsp:]
    assert len(got) == len(expected_rsp), "find response count"
    for n, ((vtx, *want), seen) in enumerate(zip(expected_rsp, got)):
        assert seen == tuple(want), (
            f"find {n} of {vtx}: expected {tuple(want)}, seen {seen}")
    assert bench.entries[first_entry:] == model.entries[model_entry:], \
        "entry links and heights differ"
    assert int(dut.odd_o.value) == model.odd, "odd count"
    assert int(dut.fuse_check_o.value) == model.check, "fusion checksum"


@cocotb.test()
async def test_deep_trees(dut):
    """Unions in a binomial order build trees as deep as union by size
    allows, with no find to compress them, then the deepest vertices are
    looked up and fused back to back while their roots lose further
    unions."""
    bench = FuseBench(dut, 18)
    await bench.start()
    await bench.scrub_all(20)
    rng = bench.rng
    d = min(bench.geo.d_max, 5)
    for window in range(4):
        layers = 6 if d == 5 else 9
        vertices = bench.geo.vertices(d, window % 2, layers)
        rng.shuffle(vertices)
        defects = rng.sample(vertices, len(vertices) // 3)
        model = await bench.new_window(21 + window, defects)
        # binomial unions: pairs, then pairs of pair roots, and so on
        groups = [[v] for v in vertices[:64]]
        items = []
        while len(groups) > 1:
            merged = []
            for a, b in zip(groups[0::2], groups[1::2]):
                items.append(("fuse", a[0], rng.randint(1, 6), b[0]))
                merged.append(a + b)
            if len(groups) % 2:
                merged.append(groups[-1])
            groups = merged
            await drive_mixed(bench, model, items)
            items = []
        # deepest first, each find next to a union of the big tree
        deep = sorted(vertices[:64],
                      key=lambda v: -len(chain(model, bench.geo.addr(v))))
        rest = vertices[64:]
        for n, v in enumerate(deep[:24]):
            items.append(("find", v))
            if rest and n % 3 == 0:
                items.append(("fuse", rest.pop(), rng.randint(1, 6), v))
            if n % 5 == 4:
                items.append(("fuse", v, rng.randint(1, 6), None))
        await drive_mixed(bench, model, items, gap=0.1 * window)
        await bench.find_all(model, vertices)


@cocotb.test()
async def test_entry_hold_and_flush(dut):
    """Entries held by their limit check wait at the head while their finds
    run, and a flush drops every job at once: no decision, tree edge or
    answer follows it, the unit is idle, and later entries and finds work on
    the state the decided entries left."""
    bench = FuseBench(dut, 19)
    await bench.start()
    await bench.scrub_all(8)
    rng = bench.rng
    d = min(bench.geo.d_max, 5)
    for window in range(3):
        vertices = bench.geo.vertices(d, window % 2, 6)
        defects = rng.sample(vertices, len(vertices) // 3)
        model = await bench.new_window(9 + window, defects)
        await drive_mixed(bench, model,
                          [("fuse", *e) for e in random_entries(vertices, 40, rng)])

        # held entries fill the ring, then are flushed undecided
        dut.entry_hold_i.value = 1
        trees, entries = len(bench.trees), len(bench.entries)
        for x, code, far in random_entries(vertices, 6 + window, rng):
            dut.fuse_valid_i.value = 1
            dut.fuse_x_i.value = bench.geo.pack(x)
            dut.fuse_dir_i.value = code
            dut.fuse_far_i.value = bench.geo.pack(far) if far else 0
            dut.fuse_far_boundary_i.value = 0 if far else 1
            while True:
                await ReadOnly()
                ready = int(dut.fuse_ready_o.value)
                await FallingEdge(dut.clk_i)
                if ready:
                    break
        dut.fuse_valid_i.value = 0
        await bench.cycles(12 + 8 * window)
        assert int(dut.entry_head_o.value), "no held entry at the head"
        assert int(dut.fuse_idle_o.value) == 0, "idle with held entries"
        # the flush is given a cycle ahead, and the entries stay held in
        # its cycle
        dut.flush_next_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.flush_next_i.value = 0
        await FallingEdge(dut.clk_i)
        dut.entry_hold_i.value = 0
        await bench.wait_idle(limit=16)
        await bench.cycles(4)
        assert len(bench.trees) == trees and len(bench.entries) == entries, \
            "a held entry was decided"
        assert int(dut.odd_o.value) == model.odd, "odd count after the flush"

        # the unit goes on from the decided state
        await drive_mixed(bench, model,
                          [("fuse", *e) for e in random_entries(vertices, 30, rng)]
                          + [("find", v) for v in vertices[:20]])
        await bench.find_all(model, vertices)


def chain(model, addr):
    path = [addr]
    while model.parent.get(path[-1], path[-1]) != path[-1]:
        path.append(model.parent[path[-1]])
    return path


# =============================================================================
# pytest entry points, one per build
# =============================================================================

SOURCES = [
    str(sbq_runner.RTL / "sbq_pkg.sv"),
    str(sbq_runner.RTL / "sbq_ram_1r1w.sv"),
    str(sbq_runner.RTL / "sbq_fuse.sv"),
    str(sbq_runner.TB / "sbq_fuse_tb.sv"),
]


@pytest.mark.parametrize("d_max", [3, 11, 17])
def test_fuse(d_max):
    sbq_runner.run(
        toplevel="sbq_fuse_tb",
        sources=SOURCES,
        test_module="test_fuse",
        build_name=f"fuse_d{d_max}",
        parameters={"DMax": d_max, "NumEngines": 4},
        extra_env={"SBQ_DMAX": str(d_max)},
    )
