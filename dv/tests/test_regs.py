# =============================================================================
# test_regs.py : APB4 register file tests against a register model
# =============================================================================

import os
import random
import re
import subprocess
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import sbq_runner
from sbq_regmap import RegisterMap

# =============================================================================
# Register map, from the interface specification, section Registers
# =============================================================================

ID_VALUE = 0x5342_5101
DIST_DEFAULT = 11
LATENCY_RESET = 10_560
BUDGET_RESET = 5_000
WEIGHT_RESET = 0x0202
WORD_MASK = 0xFFFF_FFFF

STATUS_BITS = ["abort", "drop", "reject", "overflow", "not_decoded",
               "mismatch", "retired", "late", "backstop"]
COUNTERS = ["CNT_WINDOWS", "CNT_DUPLICATED", "CNT_VOTED", "CNT_OVERFLOW",
            "CNT_NOT_DECODED", "CNT_MISMATCH", "CNT_LATE", "CNT_ABORT",
            "CNT_DROP"]
NUM_STATUS = len(STATUS_BITS)
NUM_COUNTERS = len(COUNTERS)
STATUS_MASK = (1 << NUM_STATUS) - 1
COUNT_MASK = (1 << NUM_COUNTERS) - 1
LAST_ERR_MASK = 0x1_FFFF
LAST_ERR_VALID = 1 << 3
CNT_FIRST = 0x040

# Cycles of the register file's fence on each side of its internal reset,
# from the interface specification, section Resets
RESET_FENCE = 4

OFFSETS = {
    "ID": 0x000,
    "BUILD": 0x004,
    "DIST": 0x008,
    "WINDOW": 0x00C,
    "LATENCY": 0x010,
    "BUDGET": 0x014,
    "WEIGHT": 0x018,
    "BASIS": 0x01C,
    "ENG_EN": 0x020,
    "ENG_RETIRE": 0x024,
    "ENG_RETIRED": 0x028,
    "ENG_READY": 0x02C,
    "STATUS": 0x030,
    "IRQ_EN": 0x034,
    "LIVE": 0x038,
    "CNT_CLEAR": 0x03C,
    **{name: CNT_FIRST + 4 * n for n, name in enumerate(COUNTERS)},
    "LAST_ERR": 0x070,
    "GRAPH": 0x074,
    "WEIGHT_BANK": 0x078,
    "WT_ADDR": 0x07C,
    "WT_DATA": 0x080,
    "WT_STATE": 0x084,
    "FLAGS": 0x088,
}
NAMES = {offset: name for name, offset in OFFSETS.items()}

# WT_DATA reaches the weight table, whose reads wait and whose writes can be
# refused, so the lock-step model leaves it to the weight table bench.
TABLE_REGS = {"WT_DATA"}


def lockstep(offsets):
    return {name: offset for name, offset in offsets.items()
            if name not in TABLE_REGS}


LOCKSTEP = lockstep(OFFSETS)

ACCESS = {
    "ID": "RO", "BUILD": "RO", "DIST": "RW", "WINDOW": "RW", "LATENCY": "RW",
    "BUDGET": "RW", "WEIGHT": "RW", "BASIS": "RW", "ENG_EN": "RW",
    "ENG_RETIRE": "WO", "ENG_RETIRED": "RO", "ENG_READY": "RO",
    "STATUS": "W1C", "IRQ_EN": "RW", "LIVE": "RO", "CNT_CLEAR": "WO",
    **{name: "RO" for name in COUNTERS},
    "LAST_ERR": "RO", "GRAPH": "RW", "WEIGHT_BANK": "RW", "WT_ADDR": "RW",
    "WT_DATA": "RW", "WT_STATE": "RO", "FLAGS": "RW",
}

RW_REGS = ["DIST", "WINDOW", "LATENCY", "BUDGET", "WEIGHT", "BASIS", "ENG_EN",
           "IRQ_EN", "GRAPH", "WEIGHT_BANK", "WT_ADDR", "FLAGS"]


def record_beats(d):
    """Longest commit record at distance d, from section Record layout."""
    dq_beats = -(-d * d // 64)
    s_beats = -(-((d * d - 1) // 2) // 64)
    return 2 + 2 * (1 + dq_beats) + 2 * (1 + dq_beats + 2 * s_beats)


def byte_mask(strb):
    return sum(0xFF << (8 * i) for i in range(4) if (strb >> i) & 1)


# =============================================================================
# Register model
# =============================================================================

class RegModel:
    """Cycle model of the register file: state after the last clock edge."""

    def __init__(self, d_max, engines):
        self.d_max = d_max
        self.engines = engines
        self.eng_mask = (1 << engines) - 1
        dist = min(DIST_DEFAULT, d_max)
        self.rw_mask = {
            "DIST": 0x1F, "WINDOW": 0x1F1F, "LATENCY": 0xF_FFFF,
            "BUDGET": 0xFFFF, "WEIGHT": 0x0F0F, "BASIS": 0x3,
            "ENG_EN": self.eng_mask, "IRQ_EN": STATUS_MASK,
            "GRAPH": 0x1, "WEIGHT_BANK": 0x1, "WT_ADDR": 0x7FF,
            "FLAGS": 0x1,
        }
        self.rw_reset = {
            "DIST": dist, "WINDOW": (dist << 8) | dist,
            "LATENCY": LATENCY_RESET, "BUDGET": BUDGET_RESET,
            "WEIGHT": WEIGHT_RESET, "BASIS": 0, "ENG_EN": self.eng_mask,
            "IRQ_EN": 0, "GRAPH": 0, "WEIGHT_BANK": 0, "WT_ADDR": 0,
            "FLAGS": 0,
        }
        self.build = d_max | (engines << 8) | (record_beats(d_max) << 16)
        self.reset()

    def reset(self):
        self.rw = dict(self.rw_reset)
        self.status = 0
        self.counters = [0] * NUM_COUNTERS
        self.last_err = 0
        self.retire = 0

    def reset_value(self, name):
        """Reset value of the map, with the core's inputs at 0."""
        if name == "ID":
            return ID_VALUE
        if name == "BUILD":
            return self.build
        return self.rw_reset.get(name, 0)

    def read(self, addr, live, write=False, core_open=1):
        """Read data and error of an access to addr in the current cycle.
        A write to ENG_RETIRE errs while the core is closed."""
        name = NAMES.get(addr)
        if name is None:
            return 0, True
        if name == "ENG_RETIRE" and write and not core_open:
            return 0, True
        if name == "ID":
            value = ID_VALUE
        elif name == "BUILD":
            value = self.build
        elif name in self.rw:
            value = self.rw[name]
        elif name == "ENG_RETIRED":
            value = live["eng_retired"] & self.eng_mask
        elif name == "ENG_READY":
            value = live["eng_ready"] & self.eng_mask
        elif name == "LIVE":
            value = live["live"] & 0x7
        elif name == "STATUS":
            value = self.status
        elif name in COUNTERS:
            value = self.counters[COUNTERS.index(name)]
        elif name == "LAST_ERR":
            value = self.last_err
        else:
            value = 0
        return value, False

    def edge(self, write, hw):
        """Clock edge: write is (addr, data, strb) of a completing write."""
        status_clear = 0
        count_clear = 0
        self.retire = 0
        if write is not None:
            addr, data, strb = write
            name = NAMES.get(addr)
            bits = data & byte_mask(strb)
            if name in self.rw:
                merged = (self.rw[name] & ~byte_mask(strb)) | bits
                self.rw[name] = merged & self.rw_mask[name]
            elif name == "STATUS":
                status_clear = bits & STATUS_MASK
            elif name == "ENG_RETIRE":
                self.retire = bits & self.eng_mask
            elif name == "CNT_CLEAR":
                count_clear = bits & COUNT_MASK
        self.status = (self.status & ~status_clear) | hw["status_set"]
        for n in range(NUM_COUNTERS):
            increment = (hw["count"] >> n) & 1
            if (count_clear >> n) & 1:
                self.counters[n] = increment
            else:
                self.counters[n] = (self.counters[n] + increment) & WORD_MASK
        if hw["last_err_valid"]:
            self.last_err = (hw["last_err"] & LAST_ERR_MASK) | LAST_ERR_VALID

    def irq(self):
        return int((self.status & self.rw["IRQ_EN"]) != 0)

    def xcfg(self):
        window = self.rw["WINDOW"]
        weight = self.rw["WEIGHT"]
        basis = self.rw["BASIS"]
        return {
            "cfg_d_o": self.rw["DIST"],
            "cfg_c_o": window & 0x1F,
            "cfg_u_o": (window >> 8) & 0x1F,
            "cfg_latency_o": self.rw["LATENCY"],
            "cfg_budget_o": self.rw["BUDGET"],
            "cfg_w_space_o": weight & 0xF,
            "cfg_w_time_o": (weight >> 8) & 0xF,
            "cfg_init_basis_o": basis & 1,
            "cfg_readout_basis_o": (basis >> 1) & 1,
            "cfg_graph_o": self.rw["GRAPH"],
            "cfg_weight_bank_o": self.rw["WEIGHT_BANK"],
            "cfg_flags_o": self.rw["FLAGS"],
        }


# =============================================================================
# Lock-step bench
# =============================================================================

class Transfer:
    def __init__(self, addr, write, data, strb, prot):
        self.addr = addr
        self.write = write
        self.data = data
        self.strb = strb
        self.prot = prot
        self.rdata = None
        self.err = None
        self.expect = None
        self.setup_cycle = None
        self.done_cycle = None
        self.reset_seen = False


QUIET_HW = {"status_set": 0, "count": 0, "last_err_valid": 0, "last_err": 0,
            "eng_retired": 0, "eng_ready": 0, "live": 0}


class Bench:
    """Drives inputs at the falling edge, checks every output against the
    model in the same cycle, then applies the rising edge to the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.d_max = int(os.environ.get("SBQ_DMAX", "11"))
        self.engines = int(os.environ.get("SBQ_ENGINES", "4"))
        self.rng = random.Random(seed)
        self.model = RegModel(self.d_max, self.engines)
        self.queue = deque()
        self.phase = None
        self.current = None
        self.gap = 0
        self.max_gap = 0
        self.rst = 0
        self.fence = 1
        self.core_open = 1
        self.plan = deque()
        self.reset_fn = None
        self.hw_random = False
        self.hw_fn = None
        self.hw_once = None
        self.at_edge = None
        self.cycle = 0
        self.checking = False
        self.completed = []
        self.retire_pulses = [0] * self.engines
        self.irq_history = []

    # ---------------------------------------------------------------- setup

    async def start(self):
        # reset goes low before the first clock edge, because every flop
        # and the reset pin itself start at a random value
        self.dut.rst_ni.value = 0
        self.dut.fence_i.value = 1
        self.dut.core_open_i.value = 1
        self.dut.clk_i.value = 0
        self._drive_apb(None)
        self._drive_hw(QUIET_HW)
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start(start_high=False))
        self.rst = 0
        await self.run(4)
        self.checking = True
        self.plan.extend([(1, 1)] * RESET_FENCE + [(1, 0)])
        await self.run(2 + RESET_FENCE)

    def schedule_reset(self, length):
        """The reset controller's sequence from the next cycle: the fence,
        `length` cycles of internal reset, and the fence again."""
        self.plan.extend([(1, 1)] * RESET_FENCE + [(0, 1)] * length
                         + [(1, 1)] * RESET_FENCE + [(1, 0)])

    async def reset(self, length):
        """A whole reset sequence. Returns the first cycle after the
        fence."""
        self.schedule_reset(length)
        await self.run(len(self.plan) - 1)
        return self.cycle

    # ------------------------------------------------------------- requests

    def submit(self, addr, write=False, data=0, strb=None, prot=None):
        if strb is None:
            strb = 0xF if write else 0
        if prot is None:
            prot = self.rng.randrange(8)
        transfer = Transfer(addr, write, data & WORD_MASK, strb, prot)
        self.queue.append(transfer)
        return transfer

    async def read(self, addr):
        transfer = self.submit(addr)
        await self.drain()
        return transfer

    async def write(self, addr, data, strb=0xF):
        transfer = self.submit(addr, True, data, strb)
        await self.drain()
        return transfer

    def pulse(self, **hw):
        self.hw_once = hw

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=100_000):
        for _ in range(limit):
            if not self.queue and self.phase is None:
                return
            await self.step()
        raise AssertionError("APB traffic did not drain")

    async def run_until(self, predicate, limit=1_000):
        for _ in range(limit):
            if predicate(self):
                return
            await self.step()
        raise AssertionError("condition not reached")

    # ---------------------------------------------------------------- drive

    def _drive_apb(self, phase):
        dut = self.dut
        if phase is None:
            dut.psel_i.value = 0
            dut.penable_i.value = 0
            dut.paddr_i.value = self.rng.randrange(1 << 12)
            dut.pwrite_i.value = self.rng.randrange(2)
            dut.pwdata_i.value = self.rng.randrange(1 << 32)
            dut.pstrb_i.value = self.rng.randrange(16)
            dut.pprot_i.value = self.rng.randrange(8)
            return
        transfer = self.current
        dut.psel_i.value = 1
        dut.penable_i.value = int(phase == "access")
        dut.paddr_i.value = transfer.addr
        dut.pwrite_i.value = int(transfer.write)
        dut.pwdata_i.value = transfer.data
        dut.pstrb_i.value = transfer.strb
        dut.pprot_i.value = transfer.prot

    def _drive_hw(self, hw):
        dut = self.dut
        dut.status_set_i.value = hw["status_set"]
        dut.count_i.value = hw["count"]
        dut.last_err_valid_i.value = hw["last_err_valid"]
        dut.last_err_i.value = hw["last_err"]
        dut.eng_retired_i.value = hw["eng_retired"]
        dut.eng_ready_i.value = hw["eng_ready"]
        dut.live_i.value = hw["live"]

    def _random_hw(self):
        rng = self.rng
        status = sum(1 << n for n in range(NUM_STATUS) if rng.random() < 0.04)
        count = sum(1 << n for n in range(NUM_COUNTERS) if rng.random() < 0.3)
        return {
            "status_set": status,
            "count": count,
            "last_err_valid": int(rng.random() < 0.05),
            "last_err": rng.randrange(1 << 17),
            "eng_retired": rng.randrange(1 << self.engines),
            "eng_ready": rng.randrange(1 << self.engines),
            "live": rng.randrange(8),
        }

    def _next_phase(self):
        if self.phase is None:
            if self.gap > 0:
                self.gap -= 1
            elif self.queue:
                self.current = self.queue.popleft()
                self.current.setup_cycle = self.cycle
                self.phase = "setup"
        return self.phase

    # ----------------------------------------------------------------- step

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        if self.at_edge is not None:
            self.at_edge(self)
            self.at_edge = None

        phase = self._next_phase()
        self._drive_apb(phase)
        if self.reset_fn is not None:
            self.reset_fn(self)
        if self.plan:
            self.rst, self.fence = self.plan.popleft()
        rst = self.rst
        ready = int(rst and not self.fence)
        core_open = self.core_open
        dut.rst_ni.value = rst
        dut.fence_i.value = self.fence
        dut.core_open_i.value = core_open

        hw = dict(self._random_hw() if self.hw_random else QUIET_HW)
        if self.hw_fn is not None:
            hw.update(self.hw_fn(self))
        if self.hw_once is not None:
            hw.update(self.hw_once)
            self.hw_once = None
        self._drive_hw(hw)

        # asynchronous reset acts within the cycle
        if not rst:
            self.model.reset()
            if self.current is not None:
                self.current.reset_seen = True

        await ReadOnly()
        if self.checking:
            self._check_outputs(phase, ready, hw)
        self.irq_history.append(int(dut.irq_o.value))

        # a transfer returns the register and the error as they were in the
        # cycle before the access phase completes, the setup phase or a cycle
        # held by the fence or the reset
        if phase == "setup" or (phase == "access" and not ready):
            transfer = self.current
            transfer.expect = self.model.read(transfer.addr, hw,
                                              transfer.write, core_open)

        # rising edge
        completing = phase == "access" and ready
        write = None
        if completing and self.current.write and not self.current.expect[1]:
            write = (self.current.addr, self.current.data, self.current.strb)
        if rst:
            self.model.edge(write, hw)

        if phase == "setup":
            self.phase = "access"
        elif completing:
            self.current.done_cycle = self.cycle
            self.completed.append(self.current)
            self.current = None
            self.phase = None
            self.gap = self.rng.randint(0, self.max_gap) if self.max_gap else 0
        self.cycle += 1

    def _check_outputs(self, phase, ready, hw):
        dut = self.dut
        model = self.model
        where = f"cycle {self.cycle}"

        assert int(dut.pready_o.value) == ready, f"{where}: pready_o"
        if phase == "access" and ready:
            transfer = self.current
            data, err = transfer.expect
            got_err = int(dut.pslverr_o.value)
            assert got_err == int(err), (
                f"{where}: pslverr_o {got_err} at 0x{transfer.addr:03x}")
            transfer.err = bool(got_err)
            if not transfer.write:
                got = int(dut.prdata_o.value)
                assert got == data, (
                    f"{where}: read 0x{transfer.addr:03x} got 0x{got:08x}"
                    f" expected 0x{data:08x}")
                transfer.rdata = got
        else:
            assert int(dut.pslverr_o.value) == 0, f"{where}: pslverr_o idle"

        assert int(dut.irq_o.value) == model.irq(), f"{where}: irq_o"
        assert int(dut.eng_en_o.value) == model.rw["ENG_EN"], (
            f"{where}: eng_en_o")
        retire = int(dut.retire_o.value)
        assert retire == model.retire, (
            f"{where}: retire_o 0x{retire:x} expected 0x{model.retire:x}")
        for engine in range(self.engines):
            self.retire_pulses[engine] += (retire >> engine) & 1
        for port, value in model.xcfg().items():
            got = int(getattr(dut, port).value)
            assert got == value, f"{where}: {port} {got} expected {value}"


async def new_bench(dut, seed=1):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


# =============================================================================
# Directed tests
# =============================================================================

@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value, outputs are at reset."""
    bench = await new_bench(dut)
    model = bench.model
    for name, offset in LOCKSTEP.items():
        transfer = await bench.read(offset)
        assert not transfer.err, name
        assert transfer.rdata == model.reset_value(name), (
            f"{name} 0x{transfer.rdata:08x}")
    assert int(dut.cfg_d_o.value) == min(DIST_DEFAULT, bench.d_max)
    assert int(dut.eng_en_o.value) == (1 << bench.engines) - 1
    assert int(dut.irq_o.value) == 0
    assert int(dut.retire_o.value) == 0


@cocotb.test()
async def test_access_types(dut):
    """All ones and all zeros with every pstrb pattern, read back."""
    bench = await new_bench(dut, seed=2)
    model = bench.model
    for name, offset in LOCKSTEP.items():
        for strb in range(16):
            for pattern in (WORD_MASK, 0):
                if name == "STATUS":
                    bench.pulse(status_set=STATUS_MASK)
                    await bench.run(1)
                if name in COUNTERS or name == "LAST_ERR":
                    bench.pulse(count=COUNT_MASK, last_err_valid=1,
                                last_err=bench.rng.randrange(1 << 17))
                    await bench.run(1)
                before, _ = model.read(offset, QUIET_HW)
                write = await bench.write(offset, pattern, strb)
                assert not write.err, name
                after = await bench.read(offset)
                access = ACCESS[name]
                mask = byte_mask(strb)
                if access == "RO":
                    assert after.rdata == before, name
                elif access == "WO":
                    assert after.rdata == 0, name
                elif access == "W1C":
                    assert after.rdata == before & ~(pattern & mask), name
                else:
                    field_mask = model.rw_mask[name]
                    expected = ((before & ~mask) | (pattern & mask)) & field_mask
                    assert after.rdata == expected, f"{name} strb {strb:x}"
    # engine retire pulses were checked cycle by cycle
    assert all(count > 0 for count in bench.retire_pulses)


@cocotb.test()
async def test_unmapped(dut):
    """Unmapped and unaligned addresses set pslverr, read 0, change nothing."""
    bench = await new_bench(dut, seed=3)
    model = bench.model
    for name in RW_REGS:
        await bench.write(OFFSETS[name], 0x5A5A_5A5A)
    snapshot = {name: model.read(OFFSETS[name], QUIET_HW)[0] for name in LOCKSTEP}

    unmapped = [0x064, 0x068, 0x06C, 0x08C, 0x090, 0x0FC, 0x100, 0x400, 0x800,
                0xFFC, 0x001, 0x002, 0x003, 0x009, 0x00A, 0x033, 0x071, 0x081,
                0x089, 0x08A, 0x08B]
    unmapped += [bench.rng.randrange(0x08C, 0x1000) for _ in range(40)]
    for addr in unmapped:
        read = await bench.read(addr)
        assert read.err and read.rdata == 0, f"0x{addr:03x}"
        write = await bench.write(addr, WORD_MASK, bench.rng.randrange(16))
        assert write.err, f"0x{addr:03x}"
    for name, offset in LOCKSTEP.items():
        read = await bench.read(offset)
        assert not read.err
        assert read.rdata == snapshot[name], name


@cocotb.test()
async def test_w1c_against_set(dut):
    """A W1C clear and a hardware set of one bit in one cycle leave it set."""
    bench = await new_bench(dut, seed=4)
    status = OFFSETS["STATUS"]
    for bit in range(NUM_STATUS):
        bench.pulse(status_set=STATUS_MASK)
        await bench.run(1)

        def collide(b, bit=bit):
            if b.phase == "access" and b.current.addr == status:
                return {"status_set": 1 << bit}
            return {}

        bench.hw_fn = collide
        await bench.write(status, STATUS_MASK)
        bench.hw_fn = None
        read = await bench.read(status)
        assert read.rdata == 1 << bit, f"bit {bit}: 0x{read.rdata:03x}"

        # a set of another bit in the cycle of the clear
        other = (bit + 1) % NUM_STATUS

        def collide_other(b, other=other):
            if b.phase == "access" and b.current.addr == status:
                return {"status_set": 1 << other}
            return {}

        bench.hw_fn = collide_other
        await bench.write(status, 1 << bit)
        bench.hw_fn = None
        read = await bench.read(status)
        assert read.rdata == 1 << other, f"bit {bit}: 0x{read.rdata:03x}"
        await bench.write(status, STATUS_MASK)


@cocotb.test()
async def test_counter_clear_against_increment(dut):
    """A clear and an event in one cycle give 1; counters wrap."""
    bench = await new_bench(dut, seed=5)
    clear = OFFSETS["CNT_CLEAR"]
    for _ in range(5):
        bench.pulse(count=COUNT_MASK)
        await bench.run(1)
    for n, name in enumerate(COUNTERS):
        read = await bench.read(OFFSETS[name])
        assert read.rdata == 5, name

    # every odd counter counts in the cycle of the clear
    odd = sum(1 << n for n in range(1, NUM_COUNTERS, 2))

    def collide(b):
        if b.phase == "access" and b.current.addr == clear:
            return {"count": odd}
        return {}

    bench.hw_fn = collide
    await bench.write(clear, COUNT_MASK)
    bench.hw_fn = None
    for n, name in enumerate(COUNTERS):
        read = await bench.read(OFFSETS[name])
        assert read.rdata == (n & 1), f"{name} {read.rdata}"

    # wrap at 32 bits: load the counters one below the wrap
    def load(b):
        packed = 0
        for n in range(NUM_COUNTERS):
            packed |= (WORD_MASK - 1) << (32 * n)
        b.dut.u_regs.count_q.value = packed
        b.model.counters = [WORD_MASK - 1] * NUM_COUNTERS

    bench.at_edge = load
    for _ in range(3):
        bench.pulse(count=COUNT_MASK)
        await bench.run(1)
    for name in COUNTERS:
        read = await bench.read(OFFSETS[name])
        assert read.rdata == 1, f"{name} 0x{read.rdata:08x}"


@cocotb.test()
async def test_irq(dut):
    """irq_o is the OR of STATUS bits enabled in IRQ_EN."""
    bench = await new_bench(dut, seed=6)
    status = OFFSETS["STATUS"]
    irq_en = OFFSETS["IRQ_EN"]
    for bit in range(NUM_STATUS):
        bench.pulse(status_set=1 << bit)
        await bench.run(2)
        assert int(dut.irq_o.value) == 0
        await bench.write(irq_en, 1 << bit)
        await bench.run(1)
        assert int(dut.irq_o.value) == 1, f"bit {bit}"
        await bench.write(irq_en, STATUS_MASK & ~(1 << bit))
        await bench.run(1)
        assert int(dut.irq_o.value) == 0, f"bit {bit}"
        await bench.write(irq_en, STATUS_MASK)
        await bench.run(1)
        assert int(dut.irq_o.value) == 1
        await bench.write(status, 1 << bit)
        await bench.run(1)
        assert int(dut.irq_o.value) == 0, f"bit {bit}"
        await bench.write(irq_en, 0)


@cocotb.test()
async def test_last_err(dut):
    """A capture loads bits 16:0 and sets the valid bit."""
    bench = await new_bench(dut, seed=7)
    last_err = OFFSETS["LAST_ERR"]
    for value in (0x0_0000, 0x1_FFF7, 0x0_5A35, 0x1_2340):
        bench.pulse(last_err_valid=1, last_err=value)
        await bench.run(1)
        read = await bench.read(last_err)
        assert read.rdata == value | LAST_ERR_VALID
    bench.pulse(last_err_valid=0, last_err=0x1_FFFF)
    await bench.run(1)
    read = await bench.read(last_err)
    assert read.rdata == 0x1_2340 | LAST_ERR_VALID


@cocotb.test()
async def test_read_sampling(dut):
    """A read returns the register of its setup phase: events of the setup
    and access phases show in the next read, core levels are those of the
    setup phase, and a read right after a write sees the write."""
    bench = await new_bench(dut, seed=10)
    status = OFFSETS["STATUS"]
    windows = OFFSETS["CNT_WINDOWS"]
    live = OFFSETS["LIVE"]

    def during(transfer, setup, access):
        def hw_fn(b):
            if b.current is transfer and b.phase == "setup":
                return setup
            if b.current is transfer and b.phase == "access":
                return access
            return {}
        return hw_fn

    # status bits set in the setup and in the access phase
    read = bench.submit(status)
    bench.hw_fn = during(read, {"status_set": 1 << 0}, {"status_set": 1 << 5})
    await bench.drain()
    bench.hw_fn = None
    assert read.rdata == 0, f"STATUS 0x{read.rdata:03x}"
    again = await bench.read(status)
    assert again.rdata == (1 << 0) | (1 << 5), f"STATUS 0x{again.rdata:03x}"

    # counter events in the setup and in the access phase
    read = bench.submit(windows)
    bench.hw_fn = during(read, {"count": 1}, {"count": 1})
    await bench.drain()
    bench.hw_fn = None
    assert read.rdata == 0, f"CNT_WINDOWS {read.rdata}"
    again = await bench.read(windows)
    assert again.rdata == 2, f"CNT_WINDOWS {again.rdata}"

    # core levels of the setup phase
    read = bench.submit(live)
    bench.hw_fn = during(read, {"live": 0b101}, {"live": 0b010})
    await bench.drain()
    bench.hw_fn = None
    assert read.rdata == 0b101, f"LIVE 0x{read.rdata:x}"

    # write, then a read in the next cycle
    write = bench.submit(OFFSETS["DIST"], True, 0x9)
    read = bench.submit(OFFSETS["DIST"])
    await bench.drain()
    assert read.setup_cycle == write.done_cycle + 1
    assert read.rdata == 0x9, f"DIST {read.rdata}"

    # W1C clear against a set in its access phase, then a read at once
    clear = bench.submit(status, True, (1 << 0) | (1 << 5))
    read = bench.submit(status)
    bench.hw_fn = during(clear, {}, {"status_set": 1 << 7})
    await bench.drain()
    bench.hw_fn = None
    assert read.setup_cycle == clear.done_cycle + 1
    assert read.rdata == 1 << 7, f"STATUS 0x{read.rdata:03x}"


@cocotb.test()
async def test_reset_mid_access(dut):
    """Reset asserted alone in the middle of transfers. A transfer waits
    through the fence and the reset and completes in the first cycle after
    the fence, against the reset values."""
    bench = await new_bench(dut, seed=8)
    model = bench.model
    bench.hw_random = True

    for name in RW_REGS:
        await bench.write(OFFSETS[name], 0xA5A5_A5A5 ^ bench.rng.randrange(1 << 32))
    await bench.write(OFFSETS["IRQ_EN"], STATUS_MASK)
    await bench.run(20)

    for target, write, stop_phase in (("DIST", False, "access"),
                                      ("WINDOW", True, "access"),
                                      ("LATENCY", False, "setup"),
                                      ("BUDGET", True, "setup"),
                                      ("ID", False, "access")):
        await bench.write(OFFSETS[target], 0x1234_5678)
        transfer = bench.submit(OFFSETS[target], write, 0x0000_0303)
        if stop_phase == "access":
            await bench.run_until(lambda b: b.current is transfer
                                  and b.phase == "access")
        else:
            await bench.run_until(lambda b: b.phase is None and b.gap == 0
                                  and b.queue and b.queue[0] is transfer)
        release = await bench.reset(bench.rng.randint(8, 12))
        assert transfer.done_cycle is None, "transfer completed in reset"

        # a transfer held in its access phase completes in the first cycle
        # after the fence
        await bench.drain()
        assert transfer.reset_seen
        assert transfer.done_cycle == release, (
            f"{target}: done in {transfer.done_cycle}, fence dropped in "
            f"{release}")
        if write:
            read = await bench.read(OFFSETS[target])
            mask = model.rw_mask[target]
            expected = 0x0303 & mask
            assert read.rdata == expected, target
        else:
            assert transfer.rdata == model.reset_value(target), target

    # setup phase in the last cycle of the fence and in the first cycle
    # after it
    for target in ("DIST", "STATUS", "CNT_WINDOWS", "ENG_EN"):
        for lead in (1, 0):
            bench.schedule_reset(10)
            await bench.run(len(bench.plan) - 1 - lead)
            release = bench.cycle + lead
            transfer = bench.submit(OFFSETS[target])
            await bench.drain()
            assert transfer.setup_cycle == release - lead
            assert transfer.done_cycle == release + 1 - lead, (
                f"{target}: set up in {transfer.setup_cycle}, done in "
                f"{transfer.done_cycle}, fence dropped in {release}")

    # write in the first cycle after the fence
    release = await bench.reset(10)
    transfer = bench.submit(OFFSETS["DIST"], True, 0x7)
    await bench.drain()
    assert transfer.setup_cycle == release
    assert transfer.done_cycle == release + 1
    read = await bench.read(OFFSETS["DIST"])
    assert read.rdata == 0x7


@cocotb.test()
async def test_retire_core_closed(dut):
    """An ENG_RETIRE write errs and requests nothing when the core is closed
    in the cycle before it completes, and otherwise requests its bits in the
    next cycle. The bench checks retire_o and pslverr_o in every cycle."""
    bench = await new_bench(dut, seed=12)
    retire = OFFSETS["ENG_RETIRE"]
    mask = (1 << bench.engines) - 1
    for closed in ("setup", "access", "both", "none"):
        write = bench.submit(retire, True, mask)

        def core_fn(b, write=write, closed=closed):
            if b.current is write and b.phase in ("setup", "access"):
                b.core_open = int(closed not in (b.phase, "both"))
            else:
                b.core_open = 1

        bench.reset_fn = core_fn
        await bench.drain()
        bench.reset_fn = None
        bench.core_open = 1
        assert write.err == (closed in ("setup", "both")), closed

    # a write held through the register file's reset takes the core's state
    # of the last fence cycle
    for open_last in (0, 1):
        await bench.run(2)
        pulses = list(bench.retire_pulses)
        write = bench.submit(retire, True, 1)
        await bench.run_until(lambda b: b.current is write)
        bench.schedule_reset(8)

        def core_fn(b, open_last=open_last):
            b.core_open = open_last if len(b.plan) <= 2 else 1 - open_last

        bench.reset_fn = core_fn
        await bench.drain()
        bench.reset_fn = None
        bench.core_open = 1
        await bench.run(2)
        assert write.reset_seen
        assert write.err == (not open_last), open_last
        assert bench.retire_pulses[0] - pulses[0] == open_last

    # reads and other writes do not depend on the core
    bench.core_open = 0
    for name in ("ENG_RETIRE", "ENG_EN", "STATUS"):
        read = await bench.read(OFFSETS[name])
        assert not read.err, name
    write = await bench.write(OFFSETS["ENG_EN"], mask)
    assert not write.err
    bench.core_open = 1


@cocotb.test()
async def test_irq_meets_event(dut):
    """A write to IRQ_EN or a W1C write of STATUS in the cycle of a hardware
    set: from the next cycle irq_o follows STATUS and IRQ_EN as that cycle
    leaves them, with the set applied after the clear."""
    bench = await new_bench(dut, seed=13)
    status = OFFSETS["STATUS"]
    irq_en = OFFSETS["IRQ_EN"]

    def set_in_access(transfer, bits):
        def hw_fn(b):
            if b.current is transfer and b.phase == "access":
                return {"status_set": bits}
            return {}
        return hw_fn

    async def write_meeting(addr, data, bits):
        transfer = bench.submit(addr, True, data)
        bench.hw_fn = set_in_access(transfer, bits)
        await bench.drain()
        bench.hw_fn = None
        await bench.run(1)
        return (bench.irq_history[transfer.done_cycle],
                bench.irq_history[transfer.done_cycle + 1])

    for bit in range(NUM_STATUS):
        other = (bit + 1) % NUM_STATUS
        where = f"STATUS bit {bit}"

        # enable written in the cycle of the set
        got = await write_meeting(irq_en, 1 << bit, 1 << bit)
        assert got == (0, 1), f"{where}: irq_o {got} around IRQ_EN set"

        # the set bit cleared and set again in one cycle stays
        got = await write_meeting(status, 1 << bit, 1 << bit)
        assert got == (1, 1), f"{where}: irq_o {got} around W1C and set"

        # enable cleared in the cycle of a new set
        got = await write_meeting(irq_en, 0, 1 << bit)
        assert got == (1, 0), f"{where}: irq_o {got} around IRQ_EN clear"

        # the enabled bit cleared while another, disabled, bit is set
        await bench.write(irq_en, 1 << bit)
        got = await write_meeting(status, 1 << bit, 1 << other)
        assert got == (1, 0), f"{where}: irq_o {got} around W1C and a set " \
            f"of bit {other}"
        read = await bench.read(status)
        assert read.rdata == 1 << other, f"{where}: STATUS 0x{read.rdata:03x}"

        # the enabled bit cleared while another enabled bit is set
        await bench.write(irq_en, (1 << bit) | (1 << other))
        await bench.write(status, STATUS_MASK)
        bench.pulse(status_set=1 << bit)
        await bench.run(1)
        got = await write_meeting(status, 1 << bit, 1 << other)
        assert got == (1, 1), f"{where}: irq_o {got} around W1C and a set " \
            f"of enabled bit {other}"
        await bench.write(status, STATUS_MASK)
        await bench.write(irq_en, 0)


@cocotb.test()
async def test_counter_wrap_status(dut):
    """A counter at 0xFFFF_FFFF and an event: the counter becomes 0, no
    STATUS bit is set and irq_o stays low with every IRQ_EN bit set."""
    bench = await new_bench(dut, seed=14)
    await bench.write(OFFSETS["IRQ_EN"], STATUS_MASK)

    def load(b):
        packed = 0
        for n in range(NUM_COUNTERS):
            packed |= WORD_MASK << (32 * n)
        b.dut.u_regs.count_q.value = packed
        b.model.counters = [WORD_MASK] * NUM_COUNTERS

    bench.at_edge = load
    await bench.run(2)
    for n, name in enumerate(COUNTERS):
        bench.pulse(count=1 << n)
        await bench.run(1)
        read = await bench.read(OFFSETS[name])
        assert read.rdata == 0, f"{name} 0x{read.rdata:08x} after the wrap"
        status = await bench.read(OFFSETS["STATUS"])
        assert status.rdata == 0, f"STATUS 0x{status.rdata:03x} after " \
            f"{name} wrapped"
        assert not any(bench.irq_history[-4:]), f"irq_o after {name} wrapped"
    await bench.write(OFFSETS["IRQ_EN"], 0)


@cocotb.test()
async def test_last_err_meets_access(dut):
    """A load of LAST_ERR in the setup or access phase of a read is not in
    the word read and is in the next read. A load in the completion cycle
    of any write takes effect, whatever the write."""
    bench = await new_bench(dut, seed=15)
    last_err = OFFSETS["LAST_ERR"]

    def load_in(transfer, phase, value):
        def hw_fn(b):
            if b.current is transfer and b.phase == phase:
                return {"last_err_valid": 1, "last_err": value}
            return {}
        return hw_fn

    previous = 0
    for n, phase in enumerate(("setup", "access")):
        value = 0x1_2345 ^ (0x5_0A0F * (n + 1)) & LAST_ERR_MASK
        read = bench.submit(last_err)
        bench.hw_fn = load_in(read, phase, value)
        await bench.drain()
        bench.hw_fn = None
        assert read.rdata == previous, (
            f"LAST_ERR 0x{read.rdata:05x} with a load in the {phase} phase")
        again = await bench.read(last_err)
        previous = (value & LAST_ERR_MASK) | LAST_ERR_VALID
        assert again.rdata == previous, (
            f"LAST_ERR 0x{again.rdata:05x} after a load in the {phase} phase")

    for n, (name, offset) in enumerate(LOCKSTEP.items()):
        value = (0x0_1357 * (n + 3)) & LAST_ERR_MASK & ~LAST_ERR_VALID
        write = bench.submit(offset, True, WORD_MASK)
        bench.hw_fn = load_in(write, "access", value)
        await bench.drain()
        bench.hw_fn = None
        read = await bench.read(last_err)
        assert read.rdata == value | LAST_ERR_VALID, (
            f"LAST_ERR 0x{read.rdata:05x} after a load in the cycle of a "
            f"write of {name}, expected 0x{value | LAST_ERR_VALID:05x}")
        await bench.write(OFFSETS["STATUS"], STATUS_MASK)
        await bench.write(OFFSETS["ENG_EN"], (1 << bench.engines) - 1)


@cocotb.test()
async def test_events_around_reset(dut):
    """Core events reported in the fence before the register file's
    internal reset are cleared by it, events in the internal reset are lost,
    and events from the first cycle after it, the fence included, are kept:
    each of STATUS, its counter and LAST_ERR."""
    bench = await new_bench(dut, seed=17)
    phases = {"before": 0, "reset": 1, "after": 2}
    seen = {"reset": False}

    def hw_fn(b):
        if not b.rst:
            seen["reset"] = True
            phase = "reset"
        elif b.fence:
            phase = "after" if seen["reset"] else "before"
        else:
            return {}
        n = phases[phase]
        return {"status_set": 1 << n, "count": 1 << n,
                "last_err_valid": int(phase != "after"),
                "last_err": 0x1_0000 | n}

    bench.hw_fn = hw_fn
    await bench.reset(10)
    bench.hw_fn = None
    status = await bench.read(OFFSETS["STATUS"])
    assert status.rdata == 1 << phases["after"], (
        f"STATUS 0x{status.rdata:03x}, only the bit of the fence after the "
        "reset expected")
    counts = [(await bench.read(OFFSETS[COUNTERS[n]])).rdata
              for n in range(3)]
    assert counts == [0, 0, RESET_FENCE], (
        f"counters {counts} for events in the fence before the reset, in "
        f"the reset and in the {RESET_FENCE} fence cycles after it")
    last_err = await bench.read(OFFSETS["LAST_ERR"])
    assert last_err.rdata == 0, (
        f"LAST_ERR 0x{last_err.rdata:05x} after loads before and in the "
        "reset only")


# =============================================================================
# Fields of the specification's register table
# =============================================================================

@cocotb.test()
async def test_spec_fields(dut):
    """Every field of the specification's register table, read and written
    over APB: its reset value, its width and position, its access type with
    its side effect, and reserved bits that read 0 and ignore writes."""
    bench = await new_bench(dut, seed=11)
    spec = RegisterMap(bench.d_max, bench.engines)
    wrong = []

    def expect(what, got, want):
        if got != want:
            wrong.append(f"{what}: read 0x{got:08x}, specification "
                         f"0x{want:08x}")

    # reset values, with the core's levels at 0
    for reg, offset in lockstep(spec.offsets).items():
        read = await bench.read(offset)
        assert not read.err, reg
        expect(f"{reg} after reset", read.rdata, spec.reset(reg))

    # width and position of the fields the core drives
    levels = {"eng_retired": WORD_MASK, "eng_ready": WORD_MASK,
              "live": WORD_MASK}
    bench.hw_fn = lambda b: {k: v & ((1 << len(getattr(dut, k + "_i")))
                                     - 1) for k, v in levels.items()}
    for reg in ("ENG_RETIRED", "ENG_READY", "LIVE"):
        read = await bench.read(spec.offsets[reg])
        expect(f"{reg} with every core level high", read.rdata,
               spec.mask(reg))
    bench.hw_fn = None
    bench.pulse(status_set=(1 << len(dut.status_set_i)) - 1,
                last_err_valid=1, last_err=(1 << len(dut.last_err_i)) - 1)
    await bench.run(1)
    for reg in ("STATUS", "LAST_ERR"):
        read = await bench.read(spec.offsets[reg])
        expect(f"{reg} with every input bit set", read.rdata, spec.mask(reg))

    def load_counters(b, value=WORD_MASK):
        packed = 0
        for n in range(NUM_COUNTERS):
            packed |= value << (32 * n)
        b.dut.u_regs.count_q.value = packed
        b.model.counters = [value] * NUM_COUNTERS

    bench.at_edge = load_counters
    await bench.run(2)
    for reg in COUNTERS:
        read = await bench.read(spec.offsets[reg])
        expect(f"{reg} loaded with all ones", read.rdata, spec.mask(reg))

    # each field by its access type
    for field in [f for f in spec.fields if f.register not in TABLE_REGS]:
        reg = field.register
        offset = spec.offsets[reg]
        where = f"{reg}.{field.name} ({field.access})"
        before = (await bench.read(offset)).rdata
        others = before & ~field.mask
        if field.access == "RW":
            for pattern in (field.mask, 0, field.mask & 0x5555_5555,
                            field.mask & 0xAAAA_AAAA):
                await bench.write(offset, pattern | (WORD_MASK
                                                     & ~spec.mask(reg)))
                await bench.write(offset, pattern | others)
                read = await bench.read(offset)
                expect(f"{where} after writing 0x{pattern:x}", read.rdata,
                       pattern | others)
            await bench.write(offset, before)
        elif field.access == "RO":
            for pattern in (WORD_MASK, 0, field.mask, ~before & WORD_MASK):
                await bench.write(offset, pattern)
                read = await bench.read(offset)
                expect(f"{where} after writing 0x{pattern:x}", read.rdata,
                       before)
        elif field.access == "W1C":
            for bit in range(field.lsb, field.msb + 1):
                bench.pulse(status_set=field.mask >> field.lsb)
                await bench.run(1)
                await bench.write(offset, WORD_MASK & ~field.mask)
                await bench.write(offset, 0)
                read = await bench.read(offset)
                expect(f"{where} after writing 0 and reserved bits",
                       read.rdata, field.mask)
                await bench.write(offset, 1 << bit)
                read = await bench.read(offset)
                expect(f"{where} after writing 1 to bit {bit}", read.rdata,
                       field.mask & ~(1 << bit))
            await bench.write(offset, field.mask)
        elif reg == "ENG_RETIRE":
            pulses = list(bench.retire_pulses)
            for engine in range(field.width):
                await bench.write(offset, 1 << engine)
            await bench.write(offset, WORD_MASK & ~field.mask)
            read = await bench.read(offset)
            expect(f"{where} read", read.rdata, 0)
            counts = [a - b for a, b in zip(bench.retire_pulses, pulses)]
            if counts != [1] * bench.engines:
                wrong.append(f"{where}: retire_o pulses per engine {counts} "
                             "for one write of 1 each")
        elif reg == "CNT_CLEAR":
            bench.at_edge = lambda b: load_counters(b, 0x1234_5678)
            await bench.run(2)
            for n in range(field.lsb, field.msb + 1):
                await bench.write(offset, WORD_MASK & ~field.mask)
                await bench.write(offset, 1 << n)
                for m, name in enumerate(COUNTERS):
                    read = await bench.read(spec.offsets[name])
                    expect(f"{name} after {where} bit {n}", read.rdata,
                           0 if m <= n else 0x1234_5678)
            read = await bench.read(offset)
            expect(f"{where} read", read.rdata, 0)
        else:
            wrong.append(f"{where}: no check for this access type")
    assert not wrong, "\n".join(wrong)


@cocotb.test()
async def test_spec_reads_and_reset(dut):
    """Every register of the specification's map with every field away from
    its reset value: reads, with pwdata_i all ones, have no side effect, and
    a register file reset returns every register to the reset value of the
    table."""
    bench = await new_bench(dut, seed=16)
    spec = RegisterMap(bench.d_max, bench.engines)
    wrong = []

    # every field away from its reset value
    for reg, offset in lockstep(spec.offsets).items():
        if spec.access(reg) == "RW":
            await bench.write(offset, ~spec.reset(reg) & spec.mask(reg))
    levels = {"eng_retired": (1 << bench.engines) - 1,
              "eng_ready": (1 << bench.engines) - 1, "live": 0x7}
    bench.hw_fn = lambda b: dict(levels)
    bench.pulse(status_set=STATUS_MASK, last_err_valid=1,
                last_err=LAST_ERR_MASK & ~LAST_ERR_VALID)
    await bench.run(1)

    def load(b):
        packed = 0
        for n in range(NUM_COUNTERS):
            packed |= (0x89AB_CDE0 + n) << (32 * n)
        b.dut.u_regs.count_q.value = packed
        b.model.counters = [0x89AB_CDE0 + n for n in range(NUM_COUNTERS)]

    bench.at_edge = load
    await bench.run(2)

    # two passes of reads with pwdata_i all ones
    passes = []
    pulses = list(bench.retire_pulses)
    for _ in range(2):
        words = {}
        for reg, offset in lockstep(spec.offsets).items():
            read = bench.submit(offset, False, WORD_MASK, 0)
            await bench.drain()
            if read.err:
                wrong.append(f"read of {reg} answered pslverr")
            words[reg] = read.rdata
        passes.append(words)
    for reg in lockstep(spec.offsets):
        if passes[0][reg] != passes[1][reg]:
            wrong.append(f"{reg} read 0x{passes[0][reg]:08x}, then "
                         f"0x{passes[1][reg]:08x} with no event between")
        # WT_STATE moves only with table writes and the core's latches,
        # which the weight table bench drives
        if spec.reset(reg) == passes[0][reg] \
                and reg not in ("ID", "BUILD", "WT_STATE") \
                and spec.access(reg) not in ("WO",):
            wrong.append(f"stimulus: {reg} still at its reset value")
    if bench.retire_pulses != pulses:
        wrong.append("retire_o pulsed on a read of ENG_RETIRE")

    # register file reset, with the core levels at their own reset values
    bench.hw_fn = None
    await bench.reset(10)
    for reg, offset in lockstep(spec.offsets).items():
        read = await bench.read(offset)
        if read.rdata != spec.reset(reg):
            wrong.append(f"{reg} read 0x{read.rdata:08x} after a reset, "
                         f"specification 0x{spec.reset(reg):08x}")
    assert not wrong, "\n".join(wrong)


# =============================================================================
# Random traffic
# =============================================================================

def random_transfer(bench):
    rng = bench.rng
    roll = rng.random()
    if roll < 0.06:
        addr = rng.choice([0x064, 0x068, 0x06C, rng.randrange(0x088, 0x1000),
                           rng.randrange(0x1000)])
    else:
        name = rng.choice(list(LOCKSTEP))
        if name in ("STATUS", "CNT_CLEAR", "IRQ_EN") or name in RW_REGS:
            name = rng.choice([name, name, "STATUS", "CNT_CLEAR"])
        addr = OFFSETS[name]
    write = rng.random() < 0.5
    data = rng.choice([0, WORD_MASK, rng.randrange(1 << 32),
                       1 << rng.randrange(32)])
    strb = rng.randrange(16) if write else 0
    return bench.submit(addr, write, data, strb)


@cocotb.test()
async def test_random_traffic(dut):
    """Random transfers, events and resets against the model."""
    bench = await new_bench(dut, seed=9)
    bench.hw_random = True
    bench.max_gap = 3

    def reset_fn(b):
        if not b.plan and b.rng.random() < 0.002:
            b.schedule_reset(b.rng.randint(8, 14))
        if b.rng.random() < 0.05:
            b.core_open = 1 - b.core_open

    bench.reset_fn = reset_fn
    for _ in range(3000):
        random_transfer(bench)
        if len(bench.queue) > 4:
            await bench.run(4)
    await bench.drain()
    bench.reset_fn = None
    bench.core_open = 1
    while bench.plan:
        await bench.run(1)
    await bench.run(4)

    resets = sum(1 for t in bench.completed if t.reset_seen)
    errors = sum(1 for t in bench.completed if t.err)
    dut._log.info("%d transfers, %d held across a reset, %d errors",
                  len(bench.completed), resets, errors)
    assert resets > 0 and errors > 0
    assert any(bench.irq_history)


# =============================================================================
# Builds
# =============================================================================

SOURCES = [str(sbq_runner.RTL / "sbq_pkg.sv"),
           str(sbq_runner.RTL / "sbq_regs.sv"),
           str(sbq_runner.RTL / "sbq_ram_1r1w.sv"),
           str(sbq_runner.RTL / "sbq_weight_table.sv"),
           str(sbq_runner.TB / "sbq_regs_tb.sv")]


def run_build(build_name, d_max, engines, testcase=None, seed=1):
    sbq_runner.run(
        "sbq_regs_tb", SOURCES, "test_regs", build_name,
        parameters={"DMax": d_max, "NumEngines": engines},
        testcase=testcase, seed=seed,
        extra_env={"SBQ_DMAX": str(d_max), "SBQ_ENGINES": str(engines)})


def test_regs_engines2():
    run_build("regs_d11_e2", 11, 2)


def test_regs_engines4():
    run_build("regs_d11_e4", 11, 4)


def test_regs_engines8():
    run_build("regs_d11_e8", 11, 8)


def test_regs_dmax3():
    run_build("regs_d3_e4", 3, 4)


@pytest.mark.parametrize("seed", [2, 3, 4])
def test_regs_random_initial_state(seed):
    run_build("regs_d11_e4", 11, 4, seed=seed,
              testcase=["test_reset_values", "test_reset_mid_access"])


# =============================================================================
# Software header
# =============================================================================

def test_regs_header(tmp_path):
    """The C header agrees with the register map."""
    header = sbq_runner.ROOT / "sw" / "sbq_regs.h"
    checks = {f"SBQ_{name}_OFFSET": offset for name, offset in OFFSETS.items()}
    checks.update({
        "SBQ_ID_RESET": ID_VALUE,
        "SBQ_DIST_RESET(3u)": 3,
        "SBQ_DIST_RESET(17u)": 11,
        "SBQ_WINDOW_RESET(11u)": 0x0B0B,
        "SBQ_WINDOW_RESET(5u)": 0x0505,
        "SBQ_LATENCY_RESET": LATENCY_RESET,
        "SBQ_BUDGET_RESET": BUDGET_RESET,
        "SBQ_WEIGHT_RESET": WEIGHT_RESET,
        "SBQ_ENG_EN_RESET(4u)": 0xF,
        "SBQ_STATUS_MASK": STATUS_MASK,
        "SBQ_CNT_CLEAR_MASK": COUNT_MASK,
        "SBQ_LAST_ERR_MASK": LAST_ERR_MASK,
        "SBQ_LAST_ERR_VALID": LAST_ERR_VALID,
        "SBQ_CNT_OFFSET(8u)": OFFSETS["CNT_DROP"],
        "SBQ_STATUS_BACKSTOP": 1 << STATUS_BITS.index("backstop"),
        "SBQ_STATUS_LATE": 1 << STATUS_BITS.index("late"),
        "SBQ_LATENCY_L_MASK": 0xF_FFFF,
        "SBQ_WINDOW_U_MASK": 0x1F00,
        "SBQ_WEIGHT_W_TIME_MASK": 0x0F00,
        "SBQ_BUILD_R_MAX_MASK": 0xFF_0000,
    })
    names = list(checks)
    lines = [f'  printf("%u\\n", (unsigned)({name}));' for name in names]
    source = tmp_path / "check.c"
    source.write_text(
        f'#include <stdio.h>\n#include "{header}"\nint main(void) {{\n'
        + "\n".join(lines) + "\n  return 0;\n}\n")
    binary = tmp_path / "check"
    subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-o", str(binary),
                    str(source)], check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True,
                            text=True).stdout.split()
    for name, value in zip(names, output):
        assert int(value) == checks[name], name
    text = header.read_text()
    assert re.search(r"^/\* =+\n \* sbq_regs\.h : ", text, re.M)


ACCESS_WORDS = {"read only": "RO", "read-write": "RW",
                "write 1 to clear": "W1C", "write only": "WO"}


def header_values(tmp_path, expressions):
    """Values of C expressions over the header, in order."""
    header = sbq_runner.ROOT / "sw" / "sbq_regs.h"
    lines = [f'  printf("%u\\n", (unsigned)({e}));' for e in expressions]
    source = tmp_path / "fields.c"
    source.write_text(
        f'#include <stdio.h>\n#include "{header}"\nint main(void) {{\n'
        + "\n".join(lines) + "\n  return 0;\n}\n")
    binary = tmp_path / "fields"
    build = subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-o",
                            str(binary), str(source)], capture_output=True,
                           text=True)
    assert build.returncode == 0, build.stderr
    output = subprocess.run([str(binary)], check=True, capture_output=True,
                            text=True).stdout.split()
    return [int(v) for v in output]


def header_macros():
    text = (sbq_runner.ROOT / "sw" / "sbq_regs.h").read_text()
    return set(re.findall(r"^#define (SBQ_\w+)", text, re.M)), text


def field_macros(spec, field, macros, engines):
    """(expression, expected value) pairs that carry one field of the
    specification in the header."""
    reg, name = field.register, field.name.upper()
    if field.width == 32:
        return []
    if reg.startswith("ENG_"):
        return [(f"SBQ_{reg}_MASK({engines}u)", field.mask)]
    if reg in ("STATUS", "IRQ_EN", "CNT_CLEAR"):
        return [(f"SBQ_{reg}_MASK", field.mask)]
    stem = f"SBQ_{reg}_{name}"
    if f"{stem}_MASK" in macros:
        return [(f"{stem}_MASK", field.mask), (f"{stem}_SHIFT", field.lsb)]
    if field.width == 1 and stem in macros:
        return [(stem, field.mask)]
    raise AssertionError(f"{reg}.{field.name}: no {stem}_MASK or {stem} in "
                         "the header")


def reset_macro(reg, d_max, engines, r_max):
    if reg.startswith("CNT_") and reg != "CNT_CLEAR":
        return "SBQ_CNT_RESET"
    if reg in ("DIST", "WINDOW"):
        return f"SBQ_{reg}_RESET({d_max}u)"
    if reg == "ENG_EN":
        return f"SBQ_ENG_EN_RESET({engines}u)"
    if reg == "BUILD":
        return f"SBQ_BUILD_VALUE({d_max}u, {engines}u, {r_max}u)"
    return f"SBQ_{reg}_RESET"


@pytest.mark.parametrize("d_max,engines", [(3, 2), (11, 4), (17, 8)])
def test_regs_header_fields(tmp_path, d_max, engines):
    """Every register, field, reset value, access type and STATUS bit of the
    specification's register tables is in the C header, with the same
    value."""
    spec = RegisterMap(d_max, engines)
    macros, text = header_macros()
    checks = []
    for reg, offset in lockstep(spec.offsets).items():
        checks.append((f"SBQ_{reg}_OFFSET", offset))
        checks.append((reset_macro(reg, d_max, engines, spec.r_max),
                       spec.reset(reg)))
    for field in spec.fields:
        checks += field_macros(spec, field, macros, engines)
    for bit, name in spec.status_bits().items():
        checks.append((f"SBQ_STATUS_{name.upper()}", 1 << bit))
    # the error buffer bits named in the description of LAST_ERR.buf
    buf = next(f for f in spec.of("LAST_ERR") if f.name == "buf")
    stages = re.findall(r"bit (\d+) (\w+)", buf.description)
    assert len(stages) == buf.width, buf.description
    for bit, stage in stages:
        checks.append((f"SBQ_LAST_ERR_BUF_{stage.upper()}",
                       1 << (buf.lsb + int(bit))))
    for n, reg in enumerate(r for r in spec.offsets if r.startswith("CNT_")
                            and r != "CNT_CLEAR"):
        checks.append((f"SBQ_{reg}", n))
        checks.append((f"SBQ_CNT_OFFSET({n}u)", spec.offsets[reg]))
    values = header_values(tmp_path, [e for e, _ in checks])
    wrong = [f"{e} = 0x{v:x}, specification 0x{want:x}"
             for (e, want), v in zip(checks, values) if v != want]
    assert not wrong, "; ".join(wrong)

    # access type in each register's banner
    counters = [r for r in spec.offsets if r.startswith("CNT_")
                and r != "CNT_CLEAR"]
    seen = {}
    for first, last, words in re.findall(
            r"^ \* (\w+)(?: to (\w+))? : ([a-z1 -]+?)(?:,|$)", text, re.M):
        names = counters if last else [first]
        if last:
            assert (first, last) == (counters[0], counters[-1]), first
        for name in names:
            seen[name] = ACCESS_WORDS.get(words.strip(), words)
    wrong = [f"{reg}: header {seen.get(reg)}, specification "
             f"{spec.access(reg)}" for reg in spec.offsets
             if seen.get(reg) != spec.access(reg)]
    assert not wrong, "; ".join(wrong)


def test_regs_spec_tables():
    """The register model of these tests follows the specification's
    tables: offsets, access types, field masks and reset values."""
    for d_max, engines in ((3, 4), (11, 2), (11, 8)):
        spec = RegisterMap(d_max, engines)
        model = RegModel(d_max, engines)
        assert spec.offsets == OFFSETS
        assert {r: spec.access(r) for r in spec.offsets} == ACCESS
        assert [spec.status_bits()[n] for n in range(NUM_STATUS)] == \
            STATUS_BITS
        assert [r for r in spec.offsets if r.startswith("CNT_")
                and r != "CNT_CLEAR"] == COUNTERS
        for reg in RW_REGS:
            assert spec.mask(reg) == model.rw_mask[reg], reg
        for reg in spec.offsets:
            assert spec.reset(reg) == model.reset_value(reg), reg
        assert spec.mask("STATUS") == STATUS_MASK
        assert spec.mask("CNT_CLEAR") == COUNT_MASK
        assert spec.mask("LAST_ERR") == LAST_ERR_MASK
        assert spec.of("LAST_ERR")[1].mask == LAST_ERR_VALID
        assert spec.r_max == record_beats(d_max)
