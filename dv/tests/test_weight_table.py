# =============================================================================
# test_weight_table.py : weight table tests over APB against a table model
# =============================================================================

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import sbq_runner

# =============================================================================
# Map, from the interface specification, sections Registers and Weight table
# =============================================================================

WT_ADDR = 0x07C
WT_DATA = 0x080
WT_STATE = 0x084
GRAPH = 0x074
WEIGHT_BANK = 0x078

FIELDS = 9
UNUSED_FIELD = 2
WORD_MASK = 0xFFFF_FFFF
COUNT_SHIFT = (8, 12)
REL_ENTRIES = 8


def addr_word(basis, bank, slot, half):
    return (basis << 10) | (bank << 9) | (slot << 1) | half


def split_addr(word):
    return ((word >> 10) & 1, (word >> 9) & 1, (word >> 1) & 0xFF, word & 1)


def random_word(rng):
    """A 36-bit word with every field but field 2 from 1 to 15."""
    word = 0
    for field in range(FIELDS):
        value = rng.randrange(16) if field == UNUSED_FIELD else rng.randrange(1, 16)
        word |= value << (4 * field)
    return word


def halves(word):
    return word & WORD_MASK, word >> 32


# =============================================================================
# Model
# =============================================================================

class TableModel:
    """The table as software sees it: words, written bits, the held half 0,
    the address register and the live counts."""

    def __init__(self, d_max):
        self.d_max = d_max
        self.slots = (d_max + 1) // 2 * (d_max + 1)
        self.words = {}
        self.counts = [0, 0]
        self.apb_reset()

    def apb_reset(self):
        self.written = set()
        self.stage = None
        self.addr = (0, 0, 0, 0)

    def loaded(self, basis, bank):
        return all((basis, bank, s) in self.written for s in range(self.slots))

    def loaded_bits(self):
        return sum(1 << (2 * basis + bank) for basis in (0, 1) for bank in (0, 1)
                   if self.loaded(basis, bank))

    def bank_loaded(self, bank):
        return self.loaded(0, bank) and self.loaded(1, bank)

    def judge(self, write, data, strb, core_open, latch_bank):
        """Whether a WT_DATA access set up now is refused, with the counts
        as they stand before this cycle's latch."""
        basis, bank, slot, half = self.addr
        if not core_open or slot >= self.slots:
            return True
        if not write:
            return False
        if self.counts[bank] or latch_bank == bank or strb != 0xF:
            return True
        if half == 0:
            return any(((data >> (4 * f)) & 0xF) == 0 for f in range(8)
                       if f != UNUSED_FIELD)
        return (data & 0xF) == 0 or self.stage is None

    def read_value(self):
        basis, bank, slot, half = self.addr
        key = (basis, bank, slot)
        if key not in self.written:
            return 0
        low, high = halves(self.words[key])
        return high if half else low

    def advance(self):
        basis, bank, slot, half = self.addr
        if not half:
            self.addr = (basis, bank, slot, 1)
            return
        slot += 1
        if slot == self.slots:
            slot = 0
            if bank:
                basis ^= 1
            bank ^= 1
        self.addr = (basis, bank, slot, 0)

    def complete_data(self, write, data, refused):
        basis, bank, slot, half = self.addr
        key = (basis, bank, slot)
        taken_low = write and not refused and not half
        if write and not refused:
            if half:
                self.words[key] = (self.stage & WORD_MASK) | ((data & 0xF) << 32)
                self.written.add(key)
            else:
                self.written.discard(key)
        self.stage = data if taken_low else None
        if not refused:
            self.advance()

    def write_addr(self, data):
        self.addr = split_addr(data & 0x7FF)
        self.stage = None


# =============================================================================
# Bench
# =============================================================================

class Transfer:
    def __init__(self, addr, write, data, strb):
        self.addr = addr
        self.write = write
        self.data = data & WORD_MASK
        self.strb = strb
        self.setup = None
        self.done = None
        self.rdata = None
        self.err = None
        self.expect_err = None
        self.expect_data = None
        self.held = False
        self.read_at = None


class Bench:
    """Drives every input at the falling edge before rising edge `cycle`,
    plays ingest, which judges the bank of a round-0 header accepted in
    cycle t from the loaded state of cycle t + 1 and presents the latch in
    that cycle, and checks each table transfer against the model when it
    completes."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.d_max = int(os.environ.get("SBQ_DMAX", "11"))
        self.model = TableModel(self.d_max)
        self.slots = self.model.slots
        self.rng = random.Random(seed)
        self.cycle = 0
        self.queue = deque()
        self.current = None
        self.phase = None
        self.core_open = 1
        self.core_rst = 1
        self.apb_rst = 1
        self.fence = 0
        self.round0 = {}
        self.releases = {}
        self.unlatches = {}
        self.dispatch = {}
        self.latched = []
        self.rejected = []
        self.disp_checks = deque()
        self.completed = []
        self.latch_now = None

    async def start(self):
        dut = self.dut
        dut.clk_i.value = 0
        self._idle_inputs()
        dut.core_rst_ni.value = 0
        dut.apb_rst_ni.value = 0
        dut.fence_i.value = 1
        dut.core_open_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        self.cycle = 3
        await self.run(2)

    def _idle_inputs(self):
        dut = self.dut
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        dut.paddr_i.value = 0
        dut.pwdata_i.value = 0
        dut.pstrb_i.value = 0
        for name in ("latch", "unlatch", "release"):
            getattr(dut, f"{name}_valid_i").value = 0
            getattr(dut, f"{name}_bank_i").value = 0
        dut.disp_re_i.value = 0
        dut.disp_bank_i.value = 0
        dut.disp_slot_i.value = 0

    # ------------------------------------------------------------- requests

    def submit(self, addr, write=False, data=0, strb=None):
        transfer = Transfer(addr, write, data, 0xF if strb is None else strb)
        self.queue.append(transfer)
        return transfer

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20_000):
        for _ in range(limit):
            if not self.queue and self.phase is None:
                return
            await self.step()
        raise AssertionError("APB traffic did not drain")

    async def access(self, addr, write=False, data=0, strb=None):
        transfer = self.submit(addr, write, data, strb)
        await self.drain()
        return transfer

    async def set_addr(self, basis, bank, slot, half=0):
        await self.access(WT_ADDR, True, addr_word(basis, bank, slot, half))

    async def write_word(self, word):
        """The pair of writes of one word at the current address."""
        low, high = halves(word)
        first = await self.access(WT_DATA, True, low)
        second = await self.access(WT_DATA, True, high)
        return first, second

    async def load_bank(self, basis, bank, slots=None, words=None):
        await self.set_addr(basis, bank, 0)
        for slot in range(self.slots if slots is None else slots):
            word = random_word(self.rng) if words is None else words[slot]
            first, second = await self.write_word(word)
            assert not first.err and not second.err, f"load slot {slot}"

    async def load_all(self):
        await self.set_addr(0, 0, 0)
        for _ in range(4 * self.slots):
            first, second = await self.write_word(random_word(self.rng))
            assert not first.err and not second.err

    def at(self, cycle, kind, bank, basis=None, slot=None):
        table = {"round0": self.round0, "release": self.releases,
                 "unlatch": self.unlatches}.get(kind)
        if kind == "dispatch":
            self.dispatch.setdefault(cycle, []).append((basis, bank, slot))
        else:
            table[cycle] = bank

    async def core_reset(self, closed=12, low=6):
        """The core closes, its internal reset is low inside the closed
        window, and the core opens again."""
        self.core_open = 0
        await self.run(2)
        self.core_rst = 0
        await self.run(low)
        self.core_rst = 1
        await self.run(closed - low - 2)
        self.core_open = 1

    async def apb_reset(self, low=6, fence=4):
        self.fence = 1
        await self.run(fence)
        self.apb_rst = 0
        await self.run(low)
        self.apb_rst = 1
        await self.run(fence)
        self.fence = 0

    # ----------------------------------------------------------------- step

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        cycle = self.cycle
        model = self.model

        # dispatch data read in the cycle before
        while self.disp_checks and self.disp_checks[0][0] < cycle:
            _, basis, key = self.disp_checks.popleft()
            got = (int(dut.disp_rdata_o.value) >> (36 * basis)) & ((1 << 36) - 1)
            assert got == model.words.get(key), (
                f"cycle {cycle}: dispatch read {key} got 0x{got:09x}")

        # resets and the core's state
        dut.core_open_i.value = self.core_open
        dut.core_rst_ni.value = self.core_rst
        dut.apb_rst_ni.value = self.apb_rst
        dut.fence_i.value = self.fence
        if not self.core_rst:
            model.counts = [0, 0]
        if not self.apb_rst:
            model.apb_reset()

        # ingest: the round-0 header of cycle t latches its bank in cycle
        # t + 1, only when the bank is loaded for both bases in that cycle
        latch_bank = None
        dut.latch_valid_i.value = 0
        if cycle - 1 in self.round0:
            bank = self.round0.pop(cycle - 1)
            loaded = int(dut.loaded_o.value)
            assert loaded == model.loaded_bits(), (
                f"cycle {cycle}: loaded 0x{loaded:x}, model "
                f"0x{model.loaded_bits():x}")
            if model.bank_loaded(bank):
                latch_bank = bank
                dut.latch_valid_i.value = 1
                dut.latch_bank_i.value = bank
                self.latched.append((cycle - 1, bank))
            else:
                self.rejected.append((cycle - 1, bank))
        release_bank = self.releases.pop(cycle, None)
        dut.release_valid_i.value = int(release_bank is not None)
        dut.release_bank_i.value = release_bank or 0
        unlatch_bank = self.unlatches.pop(cycle, None)
        dut.unlatch_valid_i.value = int(unlatch_bank is not None)
        dut.unlatch_bank_i.value = unlatch_bank or 0

        re = 0
        banks = 0
        slots = 0
        for basis, bank, slot in self.dispatch.pop(cycle, []):
            re |= 1 << basis
            banks |= bank << basis
            slots |= slot << (8 * basis)
            self.disp_checks.append((cycle, basis, (basis, bank, slot)))
        dut.disp_re_i.value = re
        dut.disp_bank_i.value = banks
        dut.disp_slot_i.value = slots
        self.disp_mask = re
        self.latch_now = latch_bank

        # APB
        if self.phase is None and self.queue:
            self.current = self.queue.popleft()
            self.phase = "setup"
        elif self.phase == "setup":
            self.phase = "access"
        transfer = self.current
        if self.phase is None:
            dut.psel_i.value = 0
            dut.penable_i.value = 0
        else:
            dut.psel_i.value = 1
            dut.penable_i.value = int(self.phase == "access")
            dut.paddr_i.value = transfer.addr
            dut.pwrite_i.value = int(transfer.write)
            dut.pwdata_i.value = transfer.data
            dut.pstrb_i.value = transfer.strb
        if self.phase == "setup":
            transfer.setup = cycle
            if transfer.addr == WT_DATA:
                transfer.expect_err = model.judge(
                    transfer.write, transfer.data, transfer.strb,
                    self.core_open, latch_bank)
                if not transfer.write and not transfer.expect_err:
                    transfer.expect_data = model.read_value()
        if self.phase == "access" and self.fence:
            transfer.held = True

        await ReadOnly()
        if self.phase == "access" and int(dut.pready_o.value):
            self._complete(transfer)

        # counts after this cycle's edge
        for bank in (0, 1):
            if latch_bank == bank:
                model.counts[bank] += 1
            if unlatch_bank == bank:
                model.counts[bank] -= 1
            if release_bank == bank:
                model.counts[bank] -= 1
        if self.core_rst:
            got = [int(dut.count0_o.value), int(dut.count1_o.value)]
            assert got == model.counts or latch_bank is not None or \
                release_bank is not None or unlatch_bank is not None, (
                    f"cycle {cycle}: counts {got}, model {model.counts}")

    def _complete(self, transfer):
        dut = self.dut
        model = self.model
        transfer.done = self.cycle
        transfer.err = int(dut.pslverr_o.value)
        transfer.rdata = int(dut.prdata_o.value)
        if transfer.addr == WT_DATA:
            # a write that completes in the cycle in which a round 0
            # latches its bank is refused then
            expect_err = transfer.expect_err or transfer.held or (
                transfer.write and self.latch_now == model.addr[1])
            where = (f"cycle {self.cycle}: WT_DATA {'write' if transfer.write else 'read'}"
                     f" at {model.addr} set up in {transfer.setup}")
            assert transfer.err == int(expect_err), (
                f"{where}: pslverr {transfer.err}, expected {int(expect_err)}")
            if not transfer.write:
                want = 0 if expect_err else transfer.expect_data
                assert transfer.rdata == want, (
                    f"{where}: read 0x{transfer.rdata:08x}, expected 0x{want:08x}")
            model.complete_data(transfer.write, transfer.data, bool(expect_err))
        elif transfer.addr == WT_ADDR and transfer.write and not transfer.held:
            model.write_addr(transfer.data)
        self.completed.append(transfer)
        self.current = None
        self.phase = None


async def new_bench(dut, seed=1):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


async def read_state(bench):
    word = (await bench.access(WT_STATE)).rdata
    return word & 0xF, (word >> 8) & 0xF, (word >> 12) & 0xF


# =============================================================================
# Loads and reads
# =============================================================================

@cocotb.test()
async def test_load_and_read(dut):
    """One WT_ADDR write and 8 * VPL data writes load the four banks in
    order, every read has one wait state and returns the stored half."""
    bench = await new_bench(dut)
    model = bench.model
    loaded, _, _ = await read_state(bench)
    assert loaded == 0
    await bench.load_all()
    assert model.addr == (0, 0, 0, 0)
    assert (await bench.access(WT_ADDR)).rdata == 0
    loaded, count0, count1 = await read_state(bench)
    assert (loaded, count0, count1) == (0xF, 0, 0)

    for basis in (0, 1):
        for bank in (0, 1):
            start = bench.rng.randrange(bench.slots)
            await bench.set_addr(basis, bank, start)
            for _ in range(6):
                low = await bench.access(WT_DATA)
                high = await bench.access(WT_DATA)
                for read in (low, high):
                    assert not read.err
                    assert read.done - read.setup == 2, "one wait state"
    # the reads advanced the address across the last slot
    await bench.set_addr(1, 1, bench.slots - 1, 1)
    await bench.access(WT_DATA)
    assert (await bench.access(WT_ADDR)).rdata == 0


@cocotb.test()
async def test_partial_load(dut):
    """A bank written for the rows of a smaller distance is not loaded, so
    a round 0 is rejected, and it is loaded once every row of D_MAX is
    written."""
    bench = await new_bench(dut, seed=2)
    model = bench.model
    half_cols = (bench.d_max + 1) // 2
    small = min(7, bench.d_max - 2)
    rows = (small + 1) * half_cols
    for basis in (0, 1):
        await bench.load_bank(basis, 0, slots=rows)
    assert (await read_state(bench))[0] == 0
    bench.at(bench.cycle + 3, "round0", 0)
    await bench.run(5)
    assert bench.rejected and not bench.latched

    # the last words of X only: still not loaded for Z
    await bench.set_addr(0, 0, rows)
    for _ in range(bench.slots - rows):
        await bench.write_word(random_word(bench.rng))
    assert (await read_state(bench))[0] == 0b0001
    bench.at(bench.cycle + 3, "round0", 0)
    await bench.run(5)
    assert not bench.latched

    await bench.set_addr(1, 0, rows)
    for _ in range(bench.slots - rows):
        await bench.write_word(random_word(bench.rng))
    assert (await read_state(bench))[0] == 0b0101
    bench.at(bench.cycle + 3, "round0", 0)
    await bench.run(5)
    assert len(bench.latched) == 1
    assert (await read_state(bench))[1] == 1
    assert model.counts == [1, 0]


# =============================================================================
# Requests that meet a round 0
# =============================================================================

async def fresh_loaded(bench):
    """Both banks of both bases loaded, both counts 0, no half held."""
    await bench.core_reset()
    if bench.model.loaded_bits() != 0xF:
        await bench.load_all()


def expected_meet(half, offset):
    """(refused, latched) of a write whose setup phase is `offset` cycles
    from the round-0 header of cycle t, from the table of requests that meet
    on the table. The bank is checked, latched and counted in cycle t + 1,
    and a write that completes in that cycle or later, so one set up in
    cycle t or later, is refused. A half 0 completes in cycle
    t + offset + 1 and clears its word's bit from the next cycle, so the
    check sees it when it completes in cycle t or earlier. The half 0 of a
    half 1 was written long before, so the bank is loaded at the check only
    when the half 1 completed in cycle t or earlier, and a half 1 set up in
    cycle t meets no latch."""
    if half == 0:
        return (int(offset >= 0), int(offset >= 0))
    return (0, int(offset <= -1))


@cocotb.test()
async def test_write_meets_latch(dut):
    """A write to the bank of a round 0 at every offset of its setup phase
    from 4 cycles before to 4 after the round-0 header, of each half, on
    both banks: refused when it completes in the latch cycle or later, the
    latched bank stays loaded, and a latched slab never changes."""
    bench = await new_bench(dut, seed=3)
    model = bench.model
    outcomes = []
    for bank, half in ((b, h) for b in (0, 1) for h in (0, 1)):
        for offset in range(-4, 5):
            await fresh_loaded(bench)
            slot = bench.rng.randrange(bench.slots)
            word = random_word(bench.rng)
            low, high = halves(word)
            basis = bench.rng.randrange(2)
            await bench.set_addr(basis, bank, slot)
            if half:
                first = await bench.access(WT_DATA, True, low)
                assert not first.err
            # the write's setup phase is in cycle setup, two cycles from now
            # at the earliest
            setup = bench.cycle + 6
            t = setup - offset
            bench.at(t, "round0", bank)
            while bench.cycle < setup - 1:
                await bench.step()
            write = bench.submit(WT_DATA, True, high if half else low)
            await bench.drain()
            await bench.run(max(0, t - bench.cycle + 2))
            assert write.setup == setup, (write.setup, setup)
            latched = any(c == t for c, _ in bench.latched)
            outcome = (int(write.err), int(latched))
            outcomes.append((bank, half, offset) + outcome)
            assert outcome == expected_meet(half, offset), (
                f"bank {bank} half {half}, setup at round 0 {offset:+d}: "
                f"refused and latched {outcome}, expected "
                f"{expected_meet(half, offset)}")
            if latched:
                loaded, _, _ = await read_state(bench)
                assert loaded >> bank & 0b101 == 0b101, (
                    f"bank {bank} half {half}, setup at round 0 "
                    f"{offset:+d}: WT_STATE.loaded 0x{loaded:x} while the "
                    "bank is latched")
                # the latched slab, read by a dispatch of the written slot
                bench.at(bench.cycle + 2, "dispatch", bank, basis=basis,
                         slot=slot)
                await bench.run(4)
    dut._log.info("bank, half, offset, refused, latched: %s", outcomes)


@cocotb.test()
async def test_two_experiments_one_bank(dut):
    """Two experiments on bank 0, released out of order: writes to bank 0
    are refused until both are released, bank 1 stays writable, and a latch
    and a release in one cycle leave the count."""
    bench = await new_bench(dut, seed=4)
    model = bench.model
    await bench.load_all()
    bench.at(bench.cycle + 3, "round0", 0)
    bench.at(bench.cycle + 40, "round0", 0)
    await bench.run(45)
    assert [b for _, b in bench.latched] == [0, 0]
    assert (await read_state(bench))[1:] == (2, 0)

    async def try_write(bank):
        await bench.set_addr(0, bank, 5)
        return (await bench.access(WT_DATA, True, 0x1111_1111)).err

    assert await try_write(0)
    assert not await try_write(1)
    # the second experiment, with the shorter L, is released first
    bench.at(bench.cycle + 2, "release", 0)
    await bench.run(4)
    assert (await read_state(bench))[1:] == (1, 0)
    assert await try_write(0)

    # a latch of bank 1 and a release of bank 1 in one cycle, the latch
    # one cycle after its round-0 header
    await bench.load_bank(0, 1)
    await bench.load_bank(1, 1)
    cycle = bench.cycle + 3
    bench.at(cycle, "round0", 1)
    await bench.run(5)
    bench.at(bench.cycle + 2, "round0", 1)
    bench.at(bench.cycle + 3, "release", 1)
    await bench.run(4)
    assert (await read_state(bench))[1:] == (1, 1)

    bench.at(bench.cycle + 2, "release", 0)
    bench.at(bench.cycle + 3, "release", 1)
    await bench.run(5)
    assert (await read_state(bench))[1:] == (0, 0)
    assert not await try_write(0)

    # a round-0 packet dropped for its length gives its bank back, later
    # or in the latch cycle itself
    bench.at(bench.cycle + 2, "round0", 1)
    bench.at(bench.cycle + 6, "unlatch", 1)
    await bench.run(4)
    assert model.counts == [0, 1]
    await bench.run(4)
    assert (await read_state(bench))[1:] == (0, 0)
    bench.at(bench.cycle + 2, "round0", 1)
    bench.at(bench.cycle + 3, "unlatch", 1)
    await bench.run(6)
    assert model.counts == [0, 0]
    assert (await read_state(bench))[1:] == (0, 0)


# =============================================================================
# Resets
# =============================================================================

@cocotb.test()
async def test_core_reset(dut):
    """A core reset clears the counts and keeps the words and the loaded
    state. Table accesses set up while the core is closed are refused, one
    set up while it is open completes, and the first access after the reset
    is taken."""
    bench = await new_bench(dut, seed=5)
    model = bench.model
    await bench.load_all()
    bench.at(bench.cycle + 2, "round0", 0)
    bench.at(bench.cycle + 3, "round0", 1)
    await bench.run(5)
    assert model.counts == [1, 1]

    # a read and a write set up in the last open cycle
    await bench.set_addr(1, 0, 3)
    read = bench.submit(WT_DATA)
    await bench.step()
    bench.core_open = 0
    await bench.drain()
    assert not read.err and read.done - read.setup == 2
    write = await bench.access(WT_DATA, True, 0x2222_2222)
    assert write.err
    bench.core_rst = 0
    await bench.run(5)
    read_closed = await bench.access(WT_DATA)
    assert read_closed.err and read_closed.rdata == 0
    bench.core_rst = 1
    await bench.run(3)
    await bench.set_addr(0, 0, 6)
    bench.core_open = 1
    # first access in the first open cycle
    first = bench.submit(WT_DATA, True, 0x3333_3333)
    await bench.drain()
    assert not first.err
    assert (await bench.access(WT_DATA, True, 0x3)).err == 0
    assert (await read_state(bench)) == (0xF, 0, 0)

    # a write set up while open completes after the core closes
    await bench.set_addr(0, 1, 7)
    write = bench.submit(WT_DATA, True, 0x4444_4444)
    await bench.step()
    bench.core_open = 0
    await bench.drain()
    assert not write.err
    bench.core_open = 1
    await bench.run(2)


@cocotb.test()
async def test_apb_reset(dut):
    """An APB reset clears the loaded state, the address and the held
    half, keeps the words and the counts, and refuses a table access caught
    by its fence."""
    bench = await new_bench(dut, seed=6)
    model = bench.model
    await bench.load_all()
    bench.at(bench.cycle + 2, "round0", 1)
    await bench.run(4)
    await bench.set_addr(0, 0, 3)
    first = await bench.access(WT_DATA, True, 0x5555_5555)
    assert not first.err

    # a read caught by the fence
    await bench.set_addr(1, 1, 2)
    caught = bench.submit(WT_DATA)
    await bench.step()
    bench.fence = 1
    await bench.run(3)
    bench.apb_rst = 0
    await bench.run(5)
    bench.apb_rst = 1
    await bench.run(4)
    bench.fence = 0
    await bench.drain()
    assert caught.err and caught.rdata == 0

    assert (await read_state(bench)) == (0, 0, 1)
    assert (await bench.access(WT_ADDR)).rdata == 0
    read = await bench.access(WT_DATA)
    assert not read.err and read.rdata == 0
    await bench.set_addr(0, 0, 0, 1)
    assert (await bench.access(WT_DATA, True, 0x5)).err
    # a stored word survives: dispatch reads of the latched bank 1
    for n, slot in enumerate((0, 1, bench.slots - 1)):
        bench.at(bench.cycle + 2 + n, "dispatch", 1, basis=n % 2, slot=slot)
    await bench.run(6)

    # the first write after the reset
    await bench.set_addr(0, 0, 0)
    first, second = await bench.write_word(random_word(bench.rng))
    assert not first.err and not second.err
    assert (await read_state(bench))[0] == 0


# =============================================================================
# Refusals
# =============================================================================

@cocotb.test()
async def test_refusals(dut):
    """Zero weights, byte strobes, slots past VPL and a half 1 without its
    half 0 are refused, leave the address, and change nothing."""
    bench = await new_bench(dut, seed=7)
    model = bench.model
    await bench.set_addr(0, 1, 4)
    good = random_word(bench.rng)
    low, high = halves(good)
    for field in range(8):
        zeroed = low & ~(0xF << (4 * field))
        write = await bench.access(WT_DATA, True, zeroed)
        assert write.err == int(field != UNUSED_FIELD), field
        if not write.err:
            # field 2 of zero is taken, so finish the pair
            assert not (await bench.access(WT_DATA, True, high)).err
            await bench.set_addr(0, 1, 4)
    for strb in (0x0, 0x7, 0xE, 0x1):
        assert (await bench.access(WT_DATA, True, low, strb)).err
    assert (await bench.access(WT_ADDR)).rdata == addr_word(0, 1, 4, 0)

    # half 1 without a half 0, after a read, and after a WT_ADDR write
    await bench.set_addr(0, 1, 4, 1)
    assert (await bench.access(WT_DATA, True, high)).err
    await bench.set_addr(0, 1, 4)
    assert not (await bench.access(WT_DATA, True, low)).err
    await bench.set_addr(0, 1, 4, 1)
    assert (await bench.access(WT_DATA, True, high)).err
    await bench.set_addr(0, 1, 4)
    assert not (await bench.access(WT_DATA, True, low)).err
    assert (await bench.access(WT_DATA, True, 0)).err
    assert (await bench.access(WT_DATA, True, high)).err

    # slots past the table
    for slot in (bench.slots, bench.slots + 1, 0xFF):
        await bench.set_addr(1, 0, slot)
        assert (await bench.access(WT_DATA)).err
        assert (await bench.access(WT_DATA, True, low)).err
        assert (await bench.access(WT_ADDR)).rdata == addr_word(1, 0, slot, 0)

    # reserved bits of WT_ADDR and of half 1
    await bench.access(WT_ADDR, True, WORD_MASK)
    assert (await bench.access(WT_ADDR)).rdata == 0x7FF
    await bench.set_addr(1, 1, 0)
    await bench.access(WT_DATA, True, low)
    await bench.access(WT_DATA, True, 0xFFFF_FFF0 | (high & 0xF))
    await bench.set_addr(1, 1, 0, 1)
    assert (await bench.access(WT_DATA)).rdata == high & 0xF
    assert model.words[(1, 1, 0)] >> 32 == high & 0xF


# =============================================================================
# Reads against dispatch reads
# =============================================================================

@cocotb.test()
async def test_read_meets_dispatch(dut):
    """A read of a basis whose dispatch port reads waits for the first idle
    cycle and completes two cycles after it, at most VPL + 1 wait states,
    while a read of the other basis does not wait."""
    bench = await new_bench(dut, seed=8)
    await bench.load_all()
    bench.at(bench.cycle + 2, "round0", 0)
    await bench.run(4)
    waits = []
    for basis in (0, 1):
        for offset in (-2, -1, 0, 1, 3, bench.slots - 1):
            for length in (1, 2, bench.slots):
                await bench.set_addr(basis, 0, bench.rng.randrange(bench.slots),
                                     bench.rng.randrange(2))
                setup = bench.cycle + 3
                start = setup + offset
                for n in range(length):
                    bench.at(start + n, "dispatch", 0, basis=0, slot=n % bench.slots)
                while bench.cycle < setup - 1:
                    await bench.step()
                read = bench.submit(WT_DATA)
                await bench.drain()
                assert read.setup == setup
                busy = {start + n for n in range(length)} if basis == 0 else set()
                issue = setup
                while issue in busy:
                    issue += 1
                assert read.done == issue + 2, (
                    f"basis {basis} offset {offset} length {length}: done "
                    f"{read.done}, expected {issue + 2}")
                waits.append(read.done - read.setup - 1)
                await bench.run(max(0, start + length - bench.cycle + 1))
    assert max(waits) <= bench.slots + 1
    dut._log.info("wait states seen: %s", sorted(set(waits)))


# =============================================================================
# Builds
# =============================================================================

SOURCES = [str(sbq_runner.RTL / name) for name in
           ("sbq_pkg.sv", "sbq_regs.sv", "sbq_ram_1r1w.sv",
            "sbq_weight_table.sv")] + \
    [str(sbq_runner.TB / "sbq_weight_table_tb.sv")]


def run_build(build_name, d_max, engines, testcase=None, seed=1):
    sbq_runner.run(
        "sbq_weight_table_tb", SOURCES, "test_weight_table", build_name,
        parameters={"DMax": d_max, "NumEngines": engines},
        testcase=testcase, seed=seed,
        extra_env={"SBQ_DMAX": str(d_max), "SBQ_ENGINES": str(engines)})


def test_weight_table_d11():
    run_build("weight_table_d11_e4", 11, 4)


def test_weight_table_d3():
    run_build("weight_table_d3_e2", 3, 2)
