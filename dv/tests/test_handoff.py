# =============================================================================
# test_handoff.py : boundary handoff tests against a slot model
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import sbq_runner
from test_checker import FLAG, KIND_A, KIND_B, KIND_F, WIN_ENTRIES, Layout

# =============================================================================
# Model
# =============================================================================


# flags that travel to the neighbours: overflow, not decoded, mismatch
CARRIED = FLAG["overflow"] | FLAG["not_decoded"] | FLAG["mismatch"]


class HandoffModel:
    """Per window entry: the two artificial masks, their arrival flags and
    the flags carried from the A neighbours."""

    def __init__(self):
        self.lo_ok = [0] * WIN_ENTRIES
        self.hi_ok = [0] * WIN_ENTRIES
        self.art_lo = [0] * WIN_ENTRIES
        self.art_hi = [0] * WIN_ENTRIES
        self.carry = [0] * WIN_ENTRIES

    def read(self, w):
        """Read port value for entry w, with the state before the edge."""
        return (self.art_lo[w] if self.lo_ok[w] else 0,
                self.art_hi[w] if self.hi_ok[w] else 0,
                self.carry[w])

    def edge(self, clear, final):
        if clear is not None:
            self.lo_ok[clear] = 0
            self.hi_ok[clear] = 0
            self.carry[clear] = 0
        if final is not None and final["info"]["kind"] == KIND_A:
            info = final["info"]
            if info["hi_target_en"]:
                target = info["hi_target"]
                assert not self.lo_ok[target], "lower mask written twice"
                self.art_lo[target] = final["cross_hi"]
                self.lo_ok[target] = 1
                self.carry[target] |= final["flags"] & CARRIED
            if info["lo_target_en"]:
                target = info["lo_target"]
                assert not self.hi_ok[target], "upper mask written twice"
                self.art_hi[target] = final["cross_lo"]
                self.hi_ok[target] = 1
                self.carry[target] |= final["flags"] & CARRIED

    @staticmethod
    def ok_word(bits):
        return sum(bit << w for w, bit in enumerate(bits))


# =============================================================================
# Bench
# =============================================================================

class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.d_max = int(os.environ.get("SBQ_DMAX", "11"))
        self.engines = int(os.environ.get("SBQ_ENGINES", "4"))
        self.layout = Layout(self.d_max, self.engines)
        self.rng = random.Random(seed)
        self.model = HandoffModel()
        self.writes = 0
        self.reads_checked = 0

    async def start(self):
        # reset before the first clock edge, so that no assertion sees the
        # random initial state
        self.drive(None, None, 0)
        await sbq_runner.pre_reset(self.dut)
        cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start(start_high=False))
        for _ in range(3):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        await FallingEdge(self.dut.clk_i)

    def final(self, win, kind, lo=None, hi=None, flags=0, cross_lo=None,
              cross_hi=None):
        layout = self.layout
        info = {name: self.rng.getrandbits(width) for name, width in layout.info}
        info.update({"win": win, "kind": kind,
                     "lo_target_en": int(lo is not None), "lo_target": lo or 0,
                     "hi_target_en": int(hi is not None), "hi_target": hi or 0})
        if lo is None:
            info["lo_target"] = self.rng.choice([w for w in range(WIN_ENTRIES) if w != win])
        if hi is None:
            info["hi_target"] = self.rng.choice([w for w in range(WIN_ENTRIES) if w != win])
        return {"info": info, "flags": flags,
                "data_mask": self.rng.getrandbits(layout.dq),
                "cross_lo": self.rng.getrandbits(layout.vpl) if cross_lo is None else cross_lo,
                "cross_hi": self.rng.getrandbits(layout.vpl) if cross_hi is None else cross_hi}

    def drive(self, clear, final, read_win):
        dut = self.dut
        layout = self.layout
        dut.clear_valid_i.value = int(clear is not None)
        dut.clear_win_i.value = clear if clear is not None else self.rng.randrange(WIN_ENTRIES)
        if final is not None:
            word = dict(final)
            word["info"] = Layout.pack(layout.info, final["info"])
            dut.final_valid_i.value = 1
            dut.final_i.value = Layout.pack(layout.final, word)
        else:
            dut.final_valid_i.value = 0
            dut.final_i.value = self.rng.getrandbits(
                sum(width for _, width in layout.final))
        dut.art_win_i.value = read_win

    async def step(self, clear=None, final=None, read_win=None, check=True):
        if read_win is None:
            read_win = self.rng.randrange(WIN_ENTRIES)
        expected_read = self.model.read(read_win)
        self.drive(clear, final, read_win)
        await FallingEdge(self.dut.clk_i)
        if final is not None and final["info"]["kind"] == KIND_A:
            self.writes += final["info"]["lo_target_en"] + final["info"]["hi_target_en"]
        self.model.edge(clear, final)
        if check:
            self.check(read_win, expected_read)

    def check(self, read_win, expected_read):
        dut = self.dut
        model = self.model
        assert int(dut.lo_ok_o.value) == model.ok_word(model.lo_ok), "lo_ok"
        assert int(dut.hi_ok_o.value) == model.ok_word(model.hi_ok), "hi_ok"
        got = (int(dut.art_lo_o.value), int(dut.art_hi_o.value), int(dut.carry_o.value))
        assert got == expected_read, f"read of entry {read_win}: {got} != {expected_read}"
        self.reads_checked += 1

    async def core_reset(self):
        self.dut.rst_ni.value = 0
        for _ in range(3):
            self.drive(None, None, 0)
            await FallingEdge(self.dut.clk_i)
            assert int(self.dut.lo_ok_o.value) == 0 and int(self.dut.hi_ok_o.value) == 0
        self.dut.rst_ni.value = 1
        self.model = HandoffModel()


async def new_bench(dut, seed=1):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


# =============================================================================
# Directed tests
# =============================================================================

@cocotb.test()
async def test_a_window_both_targets(dut):
    """An A window writes cross_hi into the lower mask of its upper
    neighbour and cross_lo into the upper mask of its lower neighbour,
    once each, with its flags carried."""
    bench = await new_bench(dut)
    await bench.step(clear=3)
    await bench.step(clear=9)
    flags = FLAG["overflow"] | FLAG["mismatch"]
    final = bench.final(5, KIND_A, lo=3, hi=9, flags=flags)
    await bench.step(final=final)
    await bench.step(read_win=9)
    await bench.step(read_win=3)
    assert int(dut.art_lo_o.value) == 0
    assert int(dut.art_hi_o.value) == final["cross_lo"]
    assert int(dut.carry_o.value) == flags
    await bench.step(read_win=9)
    assert int(dut.art_lo_o.value) == final["cross_hi"]
    assert int(dut.lo_ok_o.value) == 1 << 9 and int(dut.hi_ok_o.value) == 1 << 3
    # the other neighbour of entry 9 arrives later and adds its flags
    final2 = bench.final(11, KIND_A, lo=9, flags=FLAG["not_decoded"], cross_lo=0)
    await bench.step(final=final2)
    await bench.step(read_win=9)
    assert int(dut.carry_o.value) == flags | FLAG["not_decoded"]


@cocotb.test()
async def test_first_and_final_windows(dut):
    """A_0 has no lower target; an F window takes only its lower mask and
    reads zero above; B and F results write nothing."""
    bench = await new_bench(dut, seed=2)
    await bench.step(clear=1)
    await bench.step(final=bench.final(0, KIND_A, hi=1))
    await bench.step(final=bench.final(1, KIND_F))
    await bench.step(final=bench.final(2, KIND_B))
    await bench.step(read_win=1)
    await bench.step(read_win=1)
    assert int(dut.art_hi_o.value) == 0
    assert int(dut.hi_ok_o.value) == 0 and int(dut.lo_ok_o.value) == 1 << 1


@cocotb.test()
async def test_clear_and_write_same_cycle(dut):
    """A clear and a write of one entry in one cycle keep the write; a
    later clear removes masks and flags of the earlier window."""
    bench = await new_bench(dut, seed=3)
    final = bench.final(4, KIND_A, lo=6, flags=FLAG["mismatch"])
    await bench.step(clear=6, final=final)
    await bench.step(read_win=6)
    assert int(dut.hi_ok_o.value) == 1 << 6
    await bench.step(read_win=6)
    assert int(dut.art_hi_o.value) == final["cross_lo"]
    await bench.step(clear=6)
    await bench.step(read_win=6)
    assert int(dut.art_hi_o.value) == 0 and int(dut.carry_o.value) == 0


@cocotb.test()
async def test_read_during_write(dut):
    """A read of the entry written in the same cycle returns the state
    before the write, masks and flags alike."""
    bench = await new_bench(dut, seed=4)
    await bench.step(clear=2)
    final = bench.final(7, KIND_A, hi=2, flags=FLAG["duplicated"])
    await bench.step(final=final, read_win=2)
    assert int(dut.art_lo_o.value) == 0 and int(dut.carry_o.value) == 0
    await bench.step(read_win=2)
    assert int(dut.art_lo_o.value) == final["cross_hi"]


# =============================================================================
# Random traffic
# =============================================================================

class Epochs:
    """A and B windows of two bases over the 16 entries, in the scheduler's
    order: a B entry is cleared when allocated, both A neighbours hand off
    into it once, and it is freed at its own final result."""

    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        self.free = list(range(WIN_ENTRIES))
        self.rng.shuffle(self.free)
        self.b_waiting = []     # (entry, needs_lo, needs_hi)
        self.a_pending = []     # (entry, lo_target, hi_target)

    def plan(self):
        rng = self.rng
        choice = rng.random()
        clear = final = None
        if choice < 0.25 and len(self.free) >= 2:
            entry = self.free.pop()
            clear = entry
            self.b_waiting.append([entry, True, True])
        elif choice < 0.55 and self.free and self.b_waiting:
            # an A window whose neighbours are waiting B entries
            entry = self.free.pop()
            lows = [b for b in self.b_waiting if b[2]]
            highs = [b for b in self.b_waiting if b[1]]
            lo = rng.choice(lows) if lows and rng.random() < 0.8 else None
            hi = rng.choice(highs) if highs and rng.random() < 0.8 else None
            if lo is not None and hi is lo:
                hi = None
            if lo is not None:
                lo[2] = False
            if hi is not None:
                hi[1] = False
            flags = rng.getrandbits(6)
            final = self.bench.final(entry, KIND_A, lo=lo[0] if lo else None,
                                     hi=hi[0] if hi else None, flags=flags)
            self.free.insert(0, entry)
        elif choice < 0.75:
            done = [b for b in self.b_waiting if not b[1] and not b[2]]
            if done:
                b = rng.choice(done)
                self.b_waiting.remove(b)
                final = self.bench.final(b[0], rng.choice([KIND_B, KIND_F]))
                self.free.insert(0, b[0])
        return clear, final

    async def run(self, cycles):
        for _ in range(cycles):
            clear, final = self.plan()
            await self.bench.step(clear=clear, final=final)


@cocotb.test()
async def test_random_epochs(dut):
    """Random clears, handoffs and reads against the model."""
    bench = await new_bench(dut, seed=10)
    await Epochs(bench).run(4000)
    dut._log.info("%d mask writes, %d reads checked", bench.writes, bench.reads_checked)
    assert bench.writes > 500


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A core reset clears every arrival flag and carried flag; masks of
    earlier windows left in the RAM read as zero."""
    bench = await new_bench(dut, seed=11)
    for round_index in range(3):
        await Epochs(bench).run(300 + 50 * round_index)
        await bench.core_reset()
        for w in range(WIN_ENTRIES):
            await bench.step(read_win=w)
    await Epochs(bench).run(500)


# =============================================================================
# Builds
# =============================================================================

SOURCES = [str(sbq_runner.RTL / name) for name in
           ("sbq_pkg.sv", "sbq_ram_1r1w.sv", "sbq_handoff.sv")] + \
    [str(sbq_runner.TB / "sbq_handoff_tb.sv")]


def run_build(build_name, d_max, engines, testcase=None, seed=1):
    sbq_runner.run(
        "sbq_handoff_tb", SOURCES, "test_handoff", build_name,
        parameters={"DMax": d_max, "NumEngines": engines},
        testcase=testcase, seed=seed,
        extra_env={"SBQ_DMAX": str(d_max), "SBQ_ENGINES": str(engines)})


def test_handoff_d11():
    run_build("handoff_d11_e4", 11, 4)
    for seed in (2, 3):
        run_build("handoff_d11_e4", 11, 4, seed=seed,
                  testcase=["test_random_epochs", "test_reset_mid_traffic"])


def test_handoff_d17():
    run_build("handoff_d17_e8", 17, 8)
