# =============================================================================
# test_slab_feed.py : slab stream tests against a table model
# =============================================================================

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import sbq_runner

GRAPH_PHEN, GRAPH_CIRCUIT = 0, 1

# The first slab beat follows the request by this many cycles: the table read
# in the next cycle, its data a cycle later and the registered beat.
BEAT_DELAY = 3


# =============================================================================
# Bench
# =============================================================================


class Bench:
    """Drives requests and checks every cycle of the stream against a model
    of the table words."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.d_max = int(dut.DMax.value)
        self.engines = int(dut.NumEngines.value)
        self.half = (self.d_max + 1) // 2
        self.vpl = (self.d_max + 1) * self.half
        self.table = [[0] * self.vpl for _ in range(2)]
        self.tick = 0
        self.expect = {}              # tick -> (owners, i, jh, word)
        self.busy_until = None        # last beat tick of the running stream
        self.owners = 0
        self.streams = 0
        self.beats = 0
        self.errors = []

    def error(self, text):
        self.errors.append(f"tick {self.tick}: {text}")
        self.dut._log.error(text)

    async def step(self, take=None):
        """One cycle. take is (graph, bank, d, owners) or None."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.tick += 1
        dut.take_i.value = int(take is not None)
        if take is not None:
            graph, bank, d, owners = take
            dut.graph_i.value = graph
            dut.bank_i.value = bank
            dut.d_i.value = d
            dut.owners_i.value = owners
        await ReadOnly()
        self.check(take)

    def check(self, take):
        dut = self.dut
        ready = int(dut.ready_o.value)
        busy = self.busy_until is not None and self.tick <= self.busy_until
        if ready == busy:
            self.error(f"ready {ready} while the stream is "
                       f"{'busy' if busy else 'free'}")
        owners_seen = int(dut.owners_o.value)
        if owners_seen != (self.owners if busy else 0):
            self.error(f"held owners {owners_seen:#x}")

        valid = int(dut.valid_o.value)
        want = self.expect.pop(self.tick, None)
        if want is None:
            if valid:
                self.error(f"beat {valid:#x} outside a stream")
        else:
            owners, i, jh, word = want
            got = (valid, int(dut.slab_i_o.value), int(dut.slab_jh_o.value),
                   int(dut.slab_word_o.value))
            if got != (owners, i, jh, word):
                self.error(f"beat {got} != {(owners, i, jh, word)}")
            self.beats += 1

        if take is not None:
            graph, bank, d, owners = take
            if busy:
                self.error("bench: request while the stream runs")
            if graph == GRAPH_CIRCUIT:
                self.streams += 1
                words = (d + 1) * self.half
                for p in range(words):
                    self.expect[self.tick + BEAT_DELAY + p] = (
                        owners, p // self.half, p % self.half,
                        self.table[bank][p])
                self.busy_until = self.tick + BEAT_DELAY + words - 1
                self.owners = owners

    async def load(self):
        """Random words into both banks, written before any request."""
        dut = self.dut
        for bank in (0, 1):
            for p in range(self.vpl):
                word = self.rng.getrandbits(36)
                self.table[bank][p] = word
                await FallingEdge(dut.clk_i)
                dut.we_i.value = 1
                dut.waddr_i.value = bank * self.vpl + p
                dut.wdata_i.value = word
        await FallingEdge(dut.clk_i)
        dut.we_i.value = 0

    def request(self, graph=None, d=None):
        d_values = list(range(3, self.d_max + 1, 2))
        return (GRAPH_CIRCUIT if graph is None else graph,
                self.rng.randint(0, 1),
                self.rng.choice(d_values) if d is None else d,
                self.rng.randint(1, (1 << self.engines) - 1))

    def free(self):
        return self.busy_until is None or self.tick >= self.busy_until

    def finish(self):
        if self.expect:
            self.error(f"{len(self.expect)} beats never came")
        if self.errors:
            raise AssertionError("\n".join(self.errors[:20]))


async def new_bench(dut, seed):
    bench = Bench(dut, seed)
    for name in ("take_i", "graph_i", "bank_i", "d_i", "owners_i", "we_i",
                 "waddr_i", "wdata_i"):
        getattr(dut, name).value = 0
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await bench.load()
    return bench


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def test_every_distance(dut):
    """One stream per distance and bank: slots 0 .. (d + 1) * HALF - 1 in
    order, each with its (i, jh), the first three cycles after the request
    and one per cycle after it, to the owners only."""
    bench = await new_bench(dut, 1)
    for d in range(3, bench.d_max + 1, 2):
        for bank in (0, 1):
            owners = bench.rng.randint(1, (1 << bench.engines) - 1)
            await bench.step((GRAPH_CIRCUIT, bank, d, owners))
            while not bench.free():
                await bench.step()
            await bench.step()
    bench.finish()
    assert bench.streams == len(range(3, bench.d_max + 1, 2)) * 2


@cocotb.test()
async def test_phenomenological(dut):
    """A phenomenological request reads nothing and sends no beat, alone or
    right after a circuit-level stream."""
    bench = await new_bench(dut, 2)
    for _ in range(4):
        await bench.step(bench.request(graph=GRAPH_PHEN))
        for _ in range(6):
            await bench.step()
            if int(bench.dut.re_o.value):
                bench.error("table read for a phenomenological window")
    await bench.step(bench.request())
    while not bench.free():
        await bench.step()
    await bench.step(bench.request(graph=GRAPH_PHEN))
    for _ in range(6):
        await bench.step()
        if int(bench.dut.re_o.value):
            bench.error("table read for a phenomenological window")
    bench.finish()
    assert bench.streams == 1


@cocotb.test()
async def test_back_to_back(dut):
    """Random requests taken in the first cycle the stream is free, or after
    a random gap, with phenomenological requests between them."""
    bench = await new_bench(dut, 3)
    for _ in range(60):
        while not (bench.free() and int(bench.dut.ready_o.value)):
            await bench.step()
        for _ in range(bench.rng.choice([0, 0, 1, 5])):
            await bench.step()
        graph = GRAPH_PHEN if bench.rng.random() < 0.2 else GRAPH_CIRCUIT
        await bench.step(bench.request(graph=graph))
    while not bench.free():
        await bench.step()
    await bench.step()
    bench.finish()
    assert bench.streams > 40


@cocotb.test()
async def test_reset_mid_stream(dut):
    """A reset in mid-stream ends it: no beat after the reset, the port is
    ready in the first cycle after it and takes a new stream there."""
    bench = await new_bench(dut, 4)
    for cut in (1, 2, 3, 4, 9):
        await bench.step(bench.request(d=bench.d_max))
        for _ in range(cut - 1):
            await bench.step()
        await FallingEdge(dut.clk_i)
        dut.take_i.value = 0
        dut.rst_ni.value = 0
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        bench.tick += 2
        bench.expect.clear()
        bench.busy_until = None
        bench.owners = 0
        await bench.step(bench.request())
        while not bench.free():
            await bench.step()
        await bench.step()
    bench.finish()


# =============================================================================
# Builds
# =============================================================================

SOURCES = [
    sbq_runner.RTL / "sbq_pkg.sv",
    sbq_runner.RTL / "sbq_ram_1r1w.sv",
    sbq_runner.RTL / "sbq_slab_feed.sv",
    sbq_runner.TB / "sbq_slab_feed_tb.sv",
]


@pytest.mark.parametrize("dmax", [3, 11, 17])
def test_slab_feed(dmax):
    sbq_runner.run(
        toplevel="sbq_slab_feed_tb",
        sources=[str(s) for s in SOURCES],
        test_module="test_slab_feed",
        build_name=f"slab_feed_d{dmax}",
        parameters={"DMax": dmax, "NumEngines": 4},
    )
