# =============================================================================
# test_top_weights.py : weight table registers at the top ports
# =============================================================================

import dataclasses
import os
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_env  # noqa: E402
from sbq_env import (  # noqa: E402
    FENCE_DROP, REG, RESET_GRACE, ROUND_MASK, STATUS_ALL, STATUS_BIT, Bench,
    Packet, RegShadow, clear_sticky, generate, packets_of, scaled_cfg)
from sbq_top_build import TopBuilds  # noqa: E402
from model.constants import Cfg  # noqa: E402
from model.experiment import XCfg, scaled_rates  # noqa: E402
from model.weight_table import (  # noqa: E402
    ADDR_MASK, BANKS, BASES, CIRCUIT_DECODE, FIELD_UNUSED, FIELDS, GRAPH,
    HALF1_MASK, ROUND0_LATCHED, ROUND0_REJECT, TABLE_REGS, WT_ADDR, WT_DATA,
    WT_STATE,
    Access, WeightTable, addr_fields, addr_value, field_of, halves,
    word_of)

D_MAX = int(os.environ.get("SBQ_DMAX", "5"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "4"))
VPL = Cfg(D_MAX).VPL
HALF = Cfg(D_MAX).HALF

# Reset controller: with a pin first low in cycle f and first high again in
# cycle r, the fence rises in f + FENCE_RISE and drops in r + FENCE_DROP.
FENCE_RISE = 3

# core and APB pin low time in the reset tests, in cycles
RESET_LENGTH = 12

# round period of the short packets that meet table writes
SHORT_PERIOD = 64


# =============================================================================
# Configuration with the graph and the bank
# =============================================================================

@dataclass(frozen=True)
class ModeCfg(XCfg):
    """Latched configuration with the weight table model's verdict on the
    round 0 that latched it, which stands for the bank's loaded state."""
    table_ok: bool = True

    def valid(self, d_max, flags_decode=None):
        return XCfg.valid(dataclasses.replace(self, bank_loaded=self.table_ok),
                          d_max, flags_decode)


class TableShadow(RegShadow):
    """Configuration registers whose latched view carries the verdict and
    the slab words of the latched bank."""

    def __init__(self, d_max, engines):
        super().__init__(d_max, engines)
        self.verdict = True
        self.slabs = ()

    def xcfg(self, k=None):
        plain = super().xcfg(k)
        if k is None:
            return plain
        fields = dict(plain.__dict__, slabs=self.slabs)
        return ModeCfg(**fields, table_ok=self.verdict)


# =============================================================================
# Bench with the weight table model
# =============================================================================

class TableBench(Bench):
    """Top bench whose table transfers are checked one by one against the
    weight table model: read data, pslverr and wait states."""

    def __init__(self, dut, seed, name):
        super().__init__(dut, seed, name)
        self.regs = TableShadow(self.d_max, self.engines)
        self.table = WeightTable(self.d_max)
        self.checked_ops = 0
        self.applied = {"core": 0, "apb": 0}
        self.round0s = []
        self.latched_packet = None
        self.table_log = []

    def apb_may_wait(self, op, k):
        return op.addr == WT_DATA and not op.write and \
            k - op.setup_cycle <= VPL + 2

    # ------------------------------------------------------------ pins

    def pulses(self, which):
        return [(fall, rise) for fall, rise in self.pins[which]]

    def core_closed_at(self, k):
        return any(fall + FENCE_RISE <= k < rise + FENCE_DROP
                   for fall, rise in self.pulses("core"))

    def fence_of(self, k):
        """The APB pulse whose fence or reset covers cycle k, or None."""
        for fall, rise in self.pulses("apb"):
            if fall >= 0 and fall + FENCE_RISE <= k < rise + FENCE_DROP:
                return (fall, rise)
        return None

    # ----------------------------------------------------------- checking

    def _apply_resets(self, before):
        """Resets of the model whose effect falls before cycle `before`."""
        for which in ("core", "apb"):
            pulses = [p for p in self.pulses(which) if p[0] >= 0]
            while self.applied[which] < len(pulses):
                fall, _ = pulses[self.applied[which]]
                # the core runs on until its fence rises
                effect = fall + FENCE_RISE
                if effect >= before:
                    break
                if which == "apb":
                    self.table.apb_reset()
                else:
                    self.table.core_reset(effect - 1)
                self.applied[which] += 1

    def sync(self, upto=None):
        """Checks every completed table transfer up to cycle upto (every one
        when None) against the model, in completion order."""
        done = self.apb.done
        while self.checked_ops < len(done):
            op = done[self.checked_ops]
            if upto is not None and op.done_cycle >= upto:
                break
            self.checked_ops += 1
            self._apply_resets(op.done_cycle)
            if op.addr in TABLE_REGS.values():
                self._check(op)
        if upto is not None:
            self._apply_resets(upto + 1)

    def _check(self, op):
        table = self.table
        access = Access(op.addr, op.write, op.data, op.strb, op.setup_cycle,
                        closed=self.core_closed_at(op.setup_cycle))
        normal_waits = 1 if op.addr == WT_DATA and not op.write and \
            not table.refusal(access) else 0
        fence = self.fence_of(op.setup_cycle + 1 + normal_waits)
        if fence is None:
            fence = self.fence_of(op.setup_cycle + 1)
        if fence is not None:
            access.held = True
            access.closed = self.core_closed_at(fence[1] + FENCE_DROP - 1)
            done = fence[1] + FENCE_DROP
        else:
            done = op.setup_cycle + 1 + normal_waits
        address = table.addr
        want = table.access(access, done)
        op.model = want
        seen = (op.rdata, op.err, op.done_cycle)
        expected = (want.rdata, want.err, done)
        self.table_log.append((op, want))
        if seen != expected:
            name = {v: k for k, v in TABLE_REGS.items()}[op.addr]
            kind = f"write 0x{op.data:08x} pstrb {op.strb:x}" if op.write \
                else "read"
            why = f", refused: {want.refusal}" if want.refusal else ""
            self.fail(
                f"{name} {kind} at WT_ADDR 0x{address:03x} set up in cycle "
                f"{op.setup_cycle}: (data, pslverr, done) seen (0x{seen[0]:x}"
                f", {seen[1]}, {seen[2]}), expected (0x{expected[0]:x}, "
                f"{expected[1]}, {expected[2]}){why}")

    # ------------------------------------------------------------ round 0

    def _accept(self, k, beat, last, marker, packet, index):
        header = not self.stream.in_packet and marker
        end = (beat >> 15) & 1
        if self.pin_level["core"] and header and \
                (beat & ROUND_MASK) == 0 and not end and not last:
            # the bank is checked in the next cycle, after the transfer
            # that completes in this one
            self._complete_now(k)
            self.sync(k + 1)
            view = self.regs.core_view(k)
            outcome = self.table.round0(k, view["GRAPH"],
                                        view["WEIGHT_BANK"])
            self.regs.verdict = outcome != ROUND0_REJECT
            bank = view["WEIGHT_BANK"]
            self.regs.slabs = tuple(
                tuple(self.table.stored(basis, bank, slot)
                      for slot in range(VPL))
                for basis in range(BASES)) \
                if outcome == ROUND0_LATCHED else ()
            self.round0s.append((k, view["GRAPH"], view["WEIGHT_BANK"],
                                 outcome))
            self.log.info("round 0 in cycle %d: graph %d, bank %d, %s", k,
                          view["GRAPH"], view["WEIGHT_BANK"], outcome)
            self.latched_packet = view["WEIGHT_BANK"] \
                if outcome == ROUND0_LATCHED else None
        elif header:
            self.latched_packet = None
        first = len(self.events)
        super()._accept(k, beat, last, marker, packet, index)
        for event in self.events[first:]:
            # a latched round-0 packet that fails its length check gives
            # its bank back in that beat's cycle
            if event.kind == "length" and self.latched_packet is not None:
                self.table.release(k, self.latched_packet)
                self.latched_packet = None
            run = event.close.run if event.close is not None else None
            if event.kind == "epoch" and event.close.final and \
                    run.xcfg.graph:
                self.table.release(event.close.release, run.xcfg.weight_bank)


    def _complete_now(self, k):
        """Samples an APB transfer that completes in cycle k ahead of the
        stream, which the base bench samples first."""
        if self.apb.phase != "access":
            return
        dut = self.dut
        pready = int(dut.pready_o.value)
        if not pready:
            return
        op = self.apb.sample(k, pready, int(dut.prdata_o.value),
                             int(dut.pslverr_o.value))
        if op.write and not op.err:
            self.regs.write(op.addr, op.data, op.strb, k)


async def new_bench(dut, name, salt):
    bench = await sbq_env.new_bench(dut, name, salt, kind=TableBench)
    bench.apb.max_gap = 1
    return bench


# =============================================================================
# Common steps
# =============================================================================

async def access(bench, name, write=False, data=0, strb=0xF, at=None):
    """One transfer, checked against the model once it completes."""
    addr = TABLE_REGS.get(name, REG.get(name))
    op = bench.apb_submit(addr, write, data, strb, at)
    await op.event.wait()
    bench.check()
    bench.sync()
    return op


async def set_addr(bench, basis, bank, slot, half=0):
    await access(bench, "WT_ADDR", True, addr_value(basis, bank, slot, half))


def random_word(rng):
    """A word of weights 1 to 15, field 2 free (0 to 15)."""
    fields = [rng.randint(1, 15) for _ in range(FIELDS)]
    fields[FIELD_UNUSED] = rng.randint(0, 15)
    return word_of(fields)


async def write_word(bench, word, high=0):
    """Both halves of a word at WT_ADDR, high set in bits 31:4 of half 1,
    which the table ignores."""
    low, top = halves(word)
    first = await access(bench, "WT_DATA", True, low)
    second = await access(bench, "WT_DATA", True, top | (high << 4))
    return first, second


async def load_bank(bench, basis, bank, words, skip_last=False):
    await set_addr(bench, basis, bank, 0)
    count = len(words) - int(skip_last)
    for slot in range(count):
        await write_word(bench, words[slot], bench.rng.getrandbits(28))


async def read_word(bench, basis, bank, slot):
    await set_addr(bench, basis, bank, slot)
    low = await access(bench, "WT_DATA")
    top = await access(bench, "WT_DATA")
    return low.rdata | (top.rdata << 32), (low, top)


def expect(bench, what, seen, want):
    if seen != want:
        bench.fail(f"{what}: seen {seen}, expected {want}")


def refused(bench, op, what):
    if not op.err or op.rdata != 0:
        bench.fail(f"{what}: pslverr {op.err}, data 0x{op.rdata:x}, "
                   "expected a refusal")


def taken(bench, op, what):
    if op.err:
        bench.fail(f"{what}: refused with pslverr")


async def state(bench):
    return (await access(bench, "WT_STATE")).rdata


def bank_words(bench):
    return [random_word(bench.rng) for _ in range(VPL)]


# =============================================================================
# Registers, word layout and auto-increment
# =============================================================================

@cocotb.test()
async def test_table_registers(dut):
    """Reset values of GRAPH, WEIGHT_BANK, WT_ADDR and WT_STATE, their field
    masks under every pstrb pattern, writes to WT_STATE ignored without an
    error, unaligned table addresses and the first unmapped one refused, a
    WT_DATA read of an unwritten word (0, one wait state), and the
    auto-increment across the two halves, a row of HALF slots, a bank, a
    basis and the wrap to X bank 0, with a slot of VPL or more refused and
    WT_ADDR left unchanged."""
    bench = await new_bench(dut, "test_table_registers", 1)
    rng = bench.rng
    for name in ("GRAPH", "WEIGHT_BANK", "WT_ADDR", "WT_STATE"):
        op = await access(bench, name)
        expect(bench, f"{name} after power-up", (op.rdata, op.err), (0, 0))

    # field masks, each write read back by the transfer that follows at once
    bench.apb.max_gap = 0
    for name, mask in (("GRAPH", 1), ("WEIGHT_BANK", 1),
                       ("WT_ADDR", ADDR_MASK)):
        for strb in range(16):
            pattern = rng.choice((0xFFFF_FFFF, 0, rng.getrandbits(32)))
            await access(bench, name, True, pattern, strb)
            await access(bench, name)
        await access(bench, name, True, 0)
    for _ in range(4):
        await access(bench, "WT_STATE", True, rng.getrandbits(32),
                     rng.randrange(16))
    expect(bench, "WT_STATE after writes", await state(bench), 0)

    # unaligned and unmapped addresses around the table
    for addr in [WT_ADDR + 1, WT_DATA + 2, WT_STATE + 3, WT_STATE + 8]:
        for write in (False, True):
            op = bench.apb_submit(addr, write, 0x1111_1111)
            await op.event.wait()
            refused(bench, op, f"access to 0x{addr:03x}")
    op = await access(bench, "WT_ADDR")
    expect(bench, "WT_ADDR after unmapped accesses", op.rdata, 0)

    # a read of an unwritten word returns 0 after one wait state
    op = await access(bench, "WT_DATA")
    expect(bench, "first WT_DATA read (data, pslverr, waits)",
           (op.rdata, op.err, op.done_cycle - op.setup_cycle - 1), (0, 0, 1))

    # auto-increment across every boundary, reads and writes alike
    word = random_word(rng)
    steps = [((0, 0, 0, 0), (0, 0, 0, 1)),
             ((0, 0, HALF - 1, 1), (0, 0, HALF, 0)),
             ((0, 0, VPL - 1, 1), (0, 1, 0, 0)),
             ((0, 1, VPL - 1, 1), (1, 0, 0, 0)),
             ((1, 0, 2 * HALF - 1, 1), (1, 0, 2 * HALF, 0)),
             ((1, 1, VPL - 1, 1), (0, 0, 0, 0))]
    for start, following in steps:
        start, following = addr_value(*start), addr_value(*following)
        for write in (False, True):
            await access(bench, "WT_ADDR", True, start)
            if write and start & 1:
                # half 1 alone is refused and does not advance
                op = await access(bench, "WT_DATA", True, 1)
                refused(bench, op, "half 1 with no half 0")
                after = await access(bench, "WT_ADDR")
                expect(bench, "WT_ADDR after a refused half 1", after.rdata,
                       start)
                continue
            op = await access(bench, "WT_DATA", write,
                              halves(word)[start & 1])
            taken(bench, op, f"WT_DATA at 0x{start:03x}")
            after = await access(bench, "WT_ADDR")
            expect(bench, f"WT_ADDR after 0x{start:03x}", after.rdata,
                   following)

    # slots of VPL or more are refused and leave WT_ADDR unchanged
    for slot in (VPL, VPL + 1, 0xFF):
        for half in (0, 1):
            start = addr_value(rng.getrandbits(1), rng.getrandbits(1), slot,
                               half)
            await access(bench, "WT_ADDR", True, start)
            for write in (False, True):
                op = await access(bench, "WT_DATA", write, 0x1111_1111)
                refused(bench, op, f"WT_DATA at slot {slot}")
            expect(bench, f"WT_ADDR after slot {slot}",
                   (await access(bench, "WT_ADDR")).rdata, start)
    bench.sync()


@cocotb.test()
async def test_table_full_load(dut):
    """One WT_ADDR write of 0 and 8 * VPL data writes load X bank 0, X bank
    1, Z bank 0 and Z bank 1 in that order, every offset of both banks of
    both bases, and leave WT_ADDR at 0 and the four banks loaded. Every
    word is read back in order by 8 * VPL reads, field 2 stored as written
    (0 included), half 1 with bits 31:4 reading 0 although they were
    written 1. Each read has one wait state."""
    bench = await new_bench(dut, "test_table_full_load", 2)
    rng = bench.rng
    words = {(basis, bank): bank_words(bench) for basis in range(BASES)
             for bank in range(BANKS)}
    order = [(basis, bank) for basis in range(BASES) for bank in range(BANKS)]
    bench.apb.max_gap = 0
    await access(bench, "WT_ADDR", True, 0)
    for basis, bank in order:
        for slot in range(VPL):
            await write_word(bench, words[(basis, bank)][slot],
                             rng.getrandbits(28) | 1)
        expect(bench, f"WT_STATE after {'XZ'[basis]} bank {bank}",
               await state(bench), (1 << (2 * basis + bank + 1)) - 1)
    expect(bench, "WT_ADDR after 8 * VPL writes",
           (await access(bench, "WT_ADDR")).rdata, 0)
    expect(bench, "WT_STATE after the full load", await state(bench), 0xF)
    waits = set()
    for basis, bank in order:
        for slot in range(VPL):
            low = await access(bench, "WT_DATA")
            top = await access(bench, "WT_DATA")
            waits |= {op.done_cycle - op.setup_cycle - 1 for op in (low, top)}
            seen = low.rdata | (top.rdata << 32)
            if seen != words[(basis, bank)][slot] or top.rdata > HALF1_MASK:
                bench.fail(f"{'XZ'[basis]} bank {bank} slot {slot} reads "
                           f"0x{seen:09x}, written 0x"
                           f"{words[(basis, bank)][slot]:09x}")
    expect(bench, "wait states of the reads", waits, {1})
    expect(bench, "WT_ADDR after 8 * VPL reads",
           (await access(bench, "WT_ADDR")).rdata, 0)
    bench.sync()


# =============================================================================
# Refused writes
# =============================================================================

@cocotb.test()
async def test_table_refusals(dut):
    """A zero weight in each of fields 0, 1 and 3 to 7 refuses a half 0,
    field 2 at zero is taken, a zero field 8 refuses a half 1, a pstrb with
    a low bit refuses either half, and a half 1 is refused unless the last
    WT_DATA transfer or WT_ADDR write was a taken half 0 (after a WT_ADDR
    write and a refused write, but not after a WT_ADDR read or transfers to
    other registers). Every refusal
    completes with pslverr, reads 0, leaves WT_ADDR and the stored word as
    they were and leaves a bank that was loaded loaded, except that a taken
    half 0 always clears its word."""
    bench = await new_bench(dut, "test_table_refusals", 3)
    rng = bench.rng
    basis, bank = 1, 0
    words = bank_words(bench)
    await load_bank(bench, basis, bank, words)
    expect(bench, "WT_STATE after loading Z bank 0", await state(bench),
           1 << (2 * basis + bank))
    slot = rng.randrange(VPL)

    # zero fields in half 0
    for index in range(8):
        fields = [rng.randint(1, 15) for _ in range(FIELDS)]
        fields[index] = 0
        low = halves(word_of(fields))[0]
        await set_addr(bench, basis, bank, slot)
        op = await access(bench, "WT_DATA", True, low)
        if index == FIELD_UNUSED:
            taken(bench, op, "half 0 with field 2 at 0")
            op = await access(bench, "WT_DATA", True, fields[8])
            taken(bench, op, "half 1 after a half 0 with field 2 at 0")
            words[slot] = word_of(fields)
        else:
            refused(bench, op, f"half 0 with field {index} at 0")
            expect(bench, "WT_ADDR after a refused half 0",
                   (await access(bench, "WT_ADDR")).rdata,
                   addr_value(basis, bank, slot, 0))
    seen, _ = await read_word(bench, basis, bank, slot)
    expect(bench, "word after the zero-field writes", seen, words[slot])

    # zero field 8 in half 1, with a taken half 0 before it
    await set_addr(bench, basis, bank, slot)
    fresh = random_word(rng)
    await access(bench, "WT_DATA", True, halves(fresh)[0])
    op = await access(bench, "WT_DATA", True, 0xFFFF_FFF0)
    refused(bench, op, "half 1 with field 8 at 0")
    expect(bench, "WT_STATE with a word half written", await state(bench), 0)
    seen, _ = await read_word(bench, basis, bank, slot)
    expect(bench, "word whose half 0 is held", seen, 0)
    await set_addr(bench, basis, bank, slot)
    await write_word(bench, fresh)
    words[slot] = fresh
    expect(bench, "WT_STATE after the word is written whole",
           await state(bench), 1 << (2 * basis + bank))

    # pstrb with a low bit, on either half
    for strb in (0x0, 0x1, 0x7, 0xE, 0xB):
        await set_addr(bench, basis, bank, slot)
        op = await access(bench, "WT_DATA", True, halves(fresh)[0], strb)
        refused(bench, op, f"half 0 with pstrb {strb:x}")
        await access(bench, "WT_DATA", True, halves(fresh)[0])
        op = await access(bench, "WT_DATA", True, halves(fresh)[1], strb)
        refused(bench, op, f"half 1 with pstrb {strb:x}")
    await set_addr(bench, basis, bank, slot)
    await write_word(bench, fresh)

    # a half 1 must follow its taken half 0 at once
    breakers = [("WT_ADDR write", ("WT_ADDR", True,
                                   addr_value(basis, bank, slot, 1))),
                ("refused half 1", ("WT_DATA", True, 0))]
    for what, (name, write, data) in breakers:
        await set_addr(bench, basis, bank, slot)
        await access(bench, "WT_DATA", True, halves(fresh)[0])
        await access(bench, name, write, data)
        op = await access(bench, "WT_DATA", True, halves(fresh)[1])
        refused(bench, op, f"half 1 after a {what}")
    # a WT_ADDR read and transfers to other registers keep the pair
    await set_addr(bench, basis, bank, slot)
    await access(bench, "WT_DATA", True, halves(fresh)[0])
    await access(bench, "WT_ADDR")
    await access(bench, "GRAPH", True, 0)
    await access(bench, "WT_STATE")
    await bench.read("STATUS")
    op = await access(bench, "WT_DATA", True, halves(fresh)[1])
    taken(bench, op, "half 1 after WT_ADDR, GRAPH, WT_STATE and STATUS "
          "transfers")
    await set_addr(bench, basis, bank, slot)
    await access(bench, "WT_DATA", True, halves(fresh)[0])
    expect(bench, "WT_STATE with the word's half 0 taken last",
           await state(bench), 0)
    await set_addr(bench, basis, bank, slot)
    await write_word(bench, fresh)
    expect(bench, "WT_STATE at the end", await state(bench),
           1 << (2 * basis + bank))
    for check in range(VPL):
        seen, _ = await read_word(bench, basis, bank, check)
        expect(bench, f"Z bank 0 slot {check}", seen, words[check])
    bench.sync()


# =============================================================================
# Loaded state and the APB reset
# =============================================================================

@cocotb.test()
async def test_table_loaded_state(dut):
    """A bank's loaded bit rises only with the half 1 of its last word,
    after VPL words for the D_MAX + 1 rows, falls with a further half 0 to
    any of its words and rises again with its half 1, and leaves the other
    banks' bits alone. An APB reset clears every loaded bit and WT_ADDR:
    the first access after it, in the first cycle out of the reset, reads 0
    like every word (none is written), a half 1 is refused, and a bank is
    loaded again only by all its words."""
    bench = await new_bench(dut, "test_table_loaded_state", 4)
    rng = bench.rng
    loaded = 0
    for basis, bank in ((0, 1), (1, 1), (0, 0), (1, 0)):
        bit = 1 << (2 * basis + bank)
        words = bank_words(bench)
        await load_bank(bench, basis, bank, words, skip_last=True)
        expect(bench, "WT_STATE before the last word", await state(bench),
               loaded)
        low, top = halves(words[-1])
        await access(bench, "WT_DATA", True, low)
        expect(bench, "WT_STATE after the last half 0", await state(bench),
               loaded)
        await access(bench, "WT_DATA", True, top)
        loaded |= bit
        expect(bench, "WT_STATE after the last half 1", await state(bench),
               loaded)

        # a further write clears the bit until its half 1
        slot = rng.randrange(VPL)
        await set_addr(bench, basis, bank, slot)
        await access(bench, "WT_DATA", True, halves(words[slot])[0])
        expect(bench, "WT_STATE after a further half 0", await state(bench),
               loaded & ~bit)
        await access(bench, "WT_DATA", True, halves(words[slot])[1])
        expect(bench, "WT_STATE after its half 1", await state(bench),
               loaded)

    # an APB reset with no transfer in flight, then an access in the first
    # cycle out of it
    fall = bench.cycle + 16
    bench.pulse_reset("apb", fall, RESET_LENGTH)
    rise = fall + RESET_LENGTH
    first = bench.apb_submit(WT_DATA, False, at=rise + FENCE_DROP)
    await first.event.wait()
    bench.sync()
    expect(bench, "first WT_DATA read after an APB reset (setup, data, "
           "pslverr)", (first.setup_cycle, first.rdata, first.err),
           (rise + FENCE_DROP, 0, 0))
    expect(bench, "WT_ADDR after the first read",
           (await access(bench, "WT_ADDR")).rdata, addr_value(0, 0, 0, 1))
    expect(bench, "WT_STATE after an APB reset", await state(bench), 0)
    for slot in range(VPL):
        seen, _ = await read_word(bench, 1, 1, slot)
        expect(bench, f"Z bank 1 slot {slot} after an APB reset", seen, 0)
    await set_addr(bench, 0, 0, 0, 1)
    op = await access(bench, "WT_DATA", True, 0x5)
    refused(bench, op, "half 1 as the first write after an APB reset")

    # reload one bank after the reset
    words = bank_words(bench)
    await load_bank(bench, 1, 1, words)
    expect(bench, "WT_STATE after reloading Z bank 1", await state(bench),
           1 << 3)
    seen, _ = await read_word(bench, 1, 1, VPL - 1)
    expect(bench, "last word of Z bank 1", seen, words[-1])
    bench.sync()


# Table transfers caught by an APB reset: (register, write, setup cycle
# relative to the pin falling). The access phase of each falls in the fence.
CAUGHT = {
    "read_wait": ("WT_DATA", False, FENCE_RISE - 2),
    "read": ("WT_DATA", False, FENCE_RISE - 1),
    "write": ("WT_DATA", True, FENCE_RISE - 1),
    "addr_read": ("WT_ADDR", False, FENCE_RISE - 1),
    "addr_write": ("WT_ADDR", True, FENCE_RISE - 1),
}


@cocotb.test()
@cocotb.parametrize(kind=list(CAUGHT))
async def test_table_apb_caught(dut, kind):
    """A table transfer whose access phase falls in the fence of an APB
    reset alone (a WT_DATA read whose wait state precedes the fence, or one
    set up in the cycle before it, a WT_DATA write, a WT_ADDR read and
    write). Each waits with pready_o low and completes in the first cycle
    after the fence. A WT_DATA transfer is refused, and a WT_ADDR transfer
    lands on the reset values. The access after it finds WT_ADDR as the
    caught transfer left it and no bank loaded."""
    bench = await new_bench(dut, f"test_table_apb_caught/kind={kind}", 8)
    name, write, offset = CAUGHT[kind]
    words = bank_words(bench)
    await load_bank(bench, 0, 1, words)
    await set_addr(bench, 0, 1, 3)
    fall = bench.cycle + 16
    rise = fall + RESET_LENGTH
    bench.pulse_reset("apb", fall, RESET_LENGTH)
    data = halves(words[3])[0] if name == "WT_DATA" else \
        addr_value(1, 0, 5, 0)
    op = bench.apb_submit(TABLE_REGS[name], write, data, at=fall + offset)
    await op.event.wait()
    after = bench.apb_submit(WT_ADDR)
    await after.event.wait()
    bench.sync()
    bench.log.info("%s caught: set up %d, done %d, pslverr %d, data 0x%x",
                   kind, op.setup_cycle, op.done_cycle, op.err, op.rdata)
    if op.setup_cycle != fall + offset:
        bench.fail(f"stimulus: set up in {op.setup_cycle}, wanted "
                   f"{fall + offset}")
    expect(bench, "done cycle of the caught transfer", op.done_cycle,
           rise + FENCE_DROP)
    expect(bench, "pslverr of the caught transfer", op.err,
           int(name == "WT_DATA"))
    expect(bench, "WT_ADDR after it", after.rdata,
           data if write and name == "WT_ADDR" else 0)
    expect(bench, "WT_STATE after the reset", await state(bench), 0)
    bench.sync()


# =============================================================================
# Core reset
# =============================================================================

# setup cycles of a table access relative to the core pin falling
CORE_OFFSETS = [-1, 0, FENCE_RISE - 1, FENCE_RISE, RESET_LENGTH,
                RESET_LENGTH + FENCE_DROP - 1, RESET_LENGTH + FENCE_DROP]


@cocotb.test()
async def test_table_core_reset(dut):
    """WT_DATA reads and writes set up at offsets around a core reset alone:
    one set up before the core's fence rises, FENCE_RISE cycles after the
    pin falls, completes normally (the write is stored, the read returns the
    stored word and has its wait state), every one set up while the core is
    closed is refused at once,
    and the first one set up in the first open cycle is taken with both
    counts at 0. WT_ADDR and WT_STATE accesses complete at once
    during the reset, and the loaded bits, the words and a half 0 held for
    its pair survive it."""
    bench = await new_bench(dut, "test_table_core_reset", 5)
    words = {bank: bank_words(bench) for bank in range(BANKS)}
    for bank in range(BANKS):
        await load_bank(bench, 0, bank, words[bank])
    expect(bench, "WT_STATE before the resets", await state(bench), 0b11)
    outcomes = []
    for offset in CORE_OFFSETS:
        for write in (False, True):
            slot = bench.rng.randrange(VPL)
            await set_addr(bench, 0, 1, slot)
            data = halves(words[1][slot])[0]
            fall = bench.cycle + 16
            rise = fall + RESET_LENGTH
            bench.pulse_reset("core", fall, RESET_LENGTH)
            op = bench.apb_submit(WT_DATA, write, data, at=fall + offset)
            # WT_ADDR and WT_STATE meanwhile, at once
            await op.event.wait()
            address = bench.apb_submit(WT_ADDR)
            table_state = bench.apb_submit(WT_STATE)
            await table_state.event.wait()
            bench.sync()
            if op.setup_cycle != fall + offset:
                bench.fail(f"stimulus: access set up in {op.setup_cycle}, "
                           f"wanted {fall + offset}")
            for other in (address, table_state):
                if other.err or other.done_cycle != other.setup_cycle + 1:
                    bench.fail(f"access to 0x{other.addr:03x} set up in "
                               f"{other.setup_cycle}: done "
                               f"{other.done_cycle}, pslverr {other.err}")
            closed = fall + FENCE_RISE <= op.setup_cycle < rise + FENCE_DROP
            outcomes.append((offset, "write" if write else "read", op.err))
            expect(bench, f"pslverr of a WT_DATA access {offset:+d} cycles "
                   "from the core pin falling", op.err, int(closed))
            await bench.wait_cycle(rise + RESET_GRACE)
            await bench.wait_core_ready()
            if write and not closed:
                # the held half 0 survives the core reset
                top = await access(bench, "WT_DATA", True,
                                   halves(words[1][slot])[1])
                taken(bench, top, "half 1 after a core reset")
            elif write:
                await set_addr(bench, 0, 1, slot)
                await write_word(bench, words[1][slot])
            expect(bench, "WT_STATE after the core reset",
                   await state(bench), 0b11)
    bench.log.info("(offset, kind, pslverr): %s", outcomes)
    for bank in range(BANKS):
        for slot in range(VPL):
            seen, _ = await read_word(bench, 0, bank, slot)
            expect(bench, f"X bank {bank} slot {slot} after the resets",
                   seen, words[bank][slot])
    bench.sync()


# =============================================================================
# Circuit-level round 0 and experiments after table traffic
# =============================================================================

def round0_packet(d, label, at=0):
    """A round-0 packet of distance d with no defects."""
    exp = generate(d, 1, 0.0, seed=1)
    return Packet(list(exp.packets[0]), at=at, tag=exp.tag, label=label)


def index_packet(d, index, label, at=0):
    exp = generate(d, 2, 0.0, seed=1)
    beats = list(exp.packets[1])
    beats[0] = (beats[0] & ~ROUND_MASK) | index
    return Packet(beats, at=at, label=label)


@cocotb.test()
async def test_circuit_round0(dut):
    """A round 0 with GRAPH.circuit set is rejected as an invalid
    configuration when the build does not take circuit-level experiments,
    whether its bank is loaded for both bases or not, and otherwise when its
    bank is not loaded (bank 1 then stays unloaded here): STATUS.reject is
    set, no experiment starts (the next round is dropped), no record leaves
    and both counts stay 0. Table writes to the bank set up two cycles
    before to two cycles after the round-0 header are taken, because a
    rejected round 0 latches no bank. GRAPH passes one flop, so a write
    completing two cycles before the header is latched and one completing
    in the cycle before is not. A phenomenological experiment after it is
    decoded exactly at L."""
    bench = await new_bench(dut, "test_circuit_round0", 6)
    d = 3
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)
    if not CIRCUIT_DECODE:
        for basis in range(BASES):
            await load_bank(bench, basis, 1, bank_words(bench))
    expect(bench, "WT_STATE with bank 1 loaded", await state(bench),
           0 if CIRCUIT_DECODE else 0b1010)
    await clear_sticky(bench)

    # both banks, loaded and not, each with writes meeting the header
    for bank, offsets in ((1, (-2, -1, 0)), (0, (1, 2)), (1, (1, 2))):
        for offset in offsets:
            await access(bench, "GRAPH", True, 1)
            await access(bench, "WEIGHT_BANK", True, bank)
            await set_addr(bench, bench.rng.getrandbits(1), bank,
                           bench.rng.randrange(VPL))
            word = random_word(bench.rng)
            start = bench.cycle + 32
            bench.send([round0_packet(d, "round 0", 0),
                        index_packet(d, 1, "round 1", SHORT_PERIOD)],
                       start=start)
            bench.apb.max_gap = 0
            low = bench.apb_submit(WT_DATA, True, halves(word)[0],
                                   at=start + offset - 2)
            top = bench.apb_submit(WT_DATA, True, halves(word)[1])
            await top.event.wait()
            bench.apb.max_gap = 1
            await bench.drain()
            bench.sync()
            header = bench.round0s[-1][0]
            bench.log.info("bank %d: half 1 set up %+d cycles from the round "
                           "0 header", bank, top.setup_cycle - header)
            if top.setup_cycle - header != offset:
                bench.fail(f"stimulus: half 1 set up in {top.setup_cycle}, "
                           f"round 0 header accepted in {header}")
            taken(bench, low, "half 0 around a circuit-level round 0")
            taken(bench, top, "half 1 around a circuit-level round 0")
            expect(bench, "model verdict", bench.round0s[-1][3],
                   ROUND0_REJECT)
            table_state = await state(bench)
            expect(bench, "WT_STATE counts after the round 0",
                   table_state >> 8, 0)
    rejects = [e for e in bench.events if e.kind == "reject"]
    expect(bench, "rejected round 0s", len(rejects), 7)
    status = await bench.read("STATUS")
    expect(bench, "STATUS.reject and STATUS.drop",
           (status >> STATUS_BIT["reject"] & 1,
            status >> STATUS_BIT["drop"] & 1), (1, 1))
    expect(bench, "CNT_DROP", await bench.read("CNT_DROP"), 7)
    expect(bench, "experiments", bench.sb.tally["experiments"], 0)

    # GRAPH latch timing, then experiments decoded at exactly L
    await bench.write("STATUS", STATUS_ALL)
    period = scaled_rates(d)[0]
    for offset, graph_before, graph_after in ((2, 0, 1), (1, 1, 0),
                                              (2, 1, 0)):
        await access(bench, "GRAPH", True, graph_before)
        exp = generate(d, 2 * xcfg.period + 1, 0.02,
                       seed=bench.seed + offset)
        start = bench.cycle + 32
        packets = packets_of(exp, period, label=f"graph {graph_before}")
        bench.send(packets, start=start)
        op = bench.apb_submit(GRAPH, True, graph_after,
                              at=start - offset - 1)
        await op.event.wait()
        await bench.drain()
        bench.sync()
        latched = bench.round0s[-1]
        if op.done_cycle != latched[0] - offset:
            bench.fail(f"stimulus: GRAPH write done in {op.done_cycle}, "
                       f"round 0 in {latched[0]}")
        want = graph_after if offset >= 2 else graph_before
        expect(bench, f"GRAPH latched with a write {offset} cycles before",
               latched[1], want)
    expect(bench, "experiments decoded", bench.sb.tally["experiments"], 1)
    await access(bench, "GRAPH", True, 0)
    exp = generate(d, 3 * xcfg.period + 1, 0.02, seed=bench.seed + 7)
    bench.send_experiment(exp, xcfg)
    await bench.drain()
    expect(bench, "experiments decoded", bench.sb.tally["experiments"], 2)
    await bench.check_counters(windows=True)
    bench.sync()


@cocotb.test()
async def test_circuit_restart(dut):
    """GRAPH.circuit written while a phenomenological experiment runs does
    not change it, and its records stay exact. A round 0 that then arrives
    in mid-experiment aborts it (its F windows leave with the abort flag at
    L after that header) and is itself rejected, because the build does not
    take circuit-level experiments or, when it does, because WEIGHT_BANK
    names the unloaded bank 1. No experiment runs and the next rounds are
    dropped. After GRAPH is cleared a new experiment is decoded exactly,
    and the counts stay 0 throughout."""
    bench = await new_bench(dut, "test_circuit_restart", 9)
    d = 3
    xcfg = scaled_cfg(d)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    await clear_sticky(bench)
    for basis in range(BASES):
        await load_bank(bench, basis, 0, bank_words(bench))
    exp = generate(d, 3 * xcfg.period + 1, 0.02, seed=bench.seed)
    packets = packets_of(exp, period, closing=False, label="running")
    restart = 2 * xcfg.period + 2
    bench.send(packets[:restart])
    while len(packets[xcfg.period].accepted) == 0:
        await bench.run_cycles(16)
    if CIRCUIT_DECODE:
        await access(bench, "WEIGHT_BANK", True, 1)
    await access(bench, "GRAPH", True, 1)

    # a round 0 in mid-experiment, with two rounds after it
    fresh = generate(d, 3, 0.0, seed=bench.seed + 1)
    tail = packets_of(fresh, period, closing=False, label="restart")
    bench.send(tail, start=packets[restart - 1].at + period)
    while bench.syn.busy() or not bench.sb.idle():
        await state(bench)
        await bench.run_cycles(32)
    await bench.drain()
    kinds = [e.kind for e in bench.events if e.kind != "epoch"]
    bench.log.info("stream events: %s", kinds)
    expect(bench, "stream events", kinds,
           ["start", "abort", "reject", "drop", "drop"])
    aborts = [ec for ec, _, _ in bench.sb.checked if ec.abort]
    expect(bench, "abort records", len(aborts), 1)
    status = await bench.read("STATUS")
    expect(bench, "STATUS.abort, reject and drop",
           tuple(status >> STATUS_BIT[n] & 1
                 for n in ("abort", "reject", "drop")), (1, 1, 1))

    await access(bench, "GRAPH", True, 0)
    again = generate(d, 2 * xcfg.period + 1, 0.02, seed=bench.seed + 2)
    bench.send_experiment(again, xcfg)
    await bench.drain()
    expect(bench, "experiments with records", bench.sb.tally["experiments"],
           2)
    expect(bench, "WT_STATE at the end", await state(bench), 0b0101)
    bench.sync()


def expected_meet(half, offset):
    """(refused, latched) of a table write to the bank of a circuit-level
    round 0, set up `offset` cycles from the round-0 header, from the
    interface specification's table of requests that meet on the table. The
    bank is checked, latched and counted in the cycle after the header, and
    a write that completes in that cycle or later is refused. A half 0 that
    completes in the header cycle or earlier leaves the bank not loaded at
    the check, and the half 0 of a half 1 was taken before it, so the bank
    is loaded at the check only when the half 1 completed by then."""
    if not CIRCUIT_DECODE:
        return (0, 0)
    if half == 0:
        return (int(offset >= 0), int(offset >= 0))
    return (0, int(offset <= -1))


@cocotb.test()
async def test_round0_meets_writes(dut):
    """A write of each half to the bank of a circuit-level round 0, set up
    from 3 cycles before to 3 after the round-0 header, on a bank loaded for
    both bases, on both banks at every offset. When the build takes
    circuit-level experiments, a write that completes in the latch cycle or
    later is refused, a half 0 taken before the header cycle and a half 1
    taken from it on leave the round 0 rejected, a latched bank stays
    loaded,
    the count of a latched bank reads 1 while its experiment runs, and the
    closing record gives the bank back. Otherwise every round 0 is rejected
    and every write is taken. Every transfer is checked against the table
    model."""
    bench = await new_bench(dut, "test_round0_meets_writes", 11)
    rng = bench.rng
    d = 3
    xcfg = scaled_cfg(d)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    await access(bench, "GRAPH", True, 1)
    await clear_sticky(bench)
    outcomes = []
    for half in (0, 1):
        for offset, bank in ((o, b) for o in range(-3, 4) for b in (0, 1)):
            await access(bench, "WEIGHT_BANK", True, bank)
            for basis in range(BASES):
                if not (await state(bench)) >> (2 * basis + bank) & 1:
                    await load_bank(bench, basis, bank, bank_words(bench))
            basis = rng.getrandbits(1)
            slot = rng.randrange(VPL)
            low, top = halves(random_word(rng))
            await set_addr(bench, basis, bank, slot, 0)
            if half:
                taken(bench, await access(bench, "WT_DATA", True, low),
                      "half 0 before the round 0")
            exp = generate(d, 2, 0.0,
                           seed=bench.seed + 4 * offset + 2 * bank + half)
            headers = len(bench.round0s)
            start = bench.cycle + 32
            bench.send(packets_of(exp, period, label=f"half {half} {offset:+d}"),
                       start=start)
            bench.apb.max_gap = 0
            write = bench.apb_submit(WT_DATA, True, top if half else low,
                                     at=start + offset)
            await write.event.wait()
            bench.apb.max_gap = 1
            while len(bench.round0s) == headers:
                await bench.run_cycles(1)
            bench.sync()
            header, _, _, verdict = bench.round0s[-1]
            if write.setup_cycle - header != offset:
                bench.fail(f"stimulus: write set up in {write.setup_cycle}, "
                           f"round 0 header accepted in {header}")
            latched = verdict == ROUND0_LATCHED
            if latched:
                # the count reaches the register file two cycles late
                await bench.run_cycles(4)
                word = await state(bench)
                expect(bench, f"live count of bank {bank} while the "
                       "experiment runs", word >> (8 + 4 * bank) & 0xF, 1)
                expect(bench, f"bank {bank} loaded for both bases while "
                       "the experiment runs", word >> bank & 0b101, 0b101)
            await bench.drain()
            bench.sync()
            outcome = (int(write.err), int(latched))
            outcomes.append((bank, half, offset) + outcome)
            expect(bench, f"bank {bank} half {half} set up {offset:+d} "
                   "cycles from the round 0 header: (refused, latched)",
                   outcome, expected_meet(half, offset))
            expect(bench, "live counts after the experiment",
                   (await state(bench)) >> 8, 0)
    bench.log.info("bank, half, offset, refused, latched: %s", outcomes)
    latched_runs = sum(o[4] for o in outcomes)
    expect(bench, "experiments", bench.sb.tally["experiments"], latched_runs)
    bench.sync()


@cocotb.test()
async def test_round0_length_drop(dut):
    """A circuit-level round 0 on a loaded bank whose packet is one beat too
    long, so that its first payload beat, in the latch cycle, fails the
    length check. When the build takes circuit-level experiments the latch
    and the give-back fall in one cycle: the count never reads 1, a write
    to the bank set up in that cycle is refused and one set up in the next
    cycle is taken. A closing experiment on the bank then counts 1 while it
    runs and gives the bank back. Otherwise the round 0 is rejected and both
    writes are taken."""
    bench = await new_bench(dut, "test_round0_length_drop", 12)
    rng = bench.rng
    d = 3
    xcfg = scaled_cfg(d)
    period = scaled_rates(d)[0]
    await bench.configure(xcfg)
    for basis in range(BASES):
        await load_bank(bench, basis, 0, bank_words(bench))
    await access(bench, "WEIGHT_BANK", True, 0)
    await access(bench, "GRAPH", True, 1)
    await clear_sticky(bench)

    long_packet = round0_packet(d, "round 0, one beat too long")
    long_packet.beats.append(long_packet.beats[-1])
    long_packet.tag = None
    headers = len(bench.round0s)
    start = bench.cycle + 32
    bench.send([long_packet], start=start)
    await set_addr(bench, rng.getrandbits(1), 0, rng.randrange(VPL))
    low = halves(random_word(rng))[0]
    bench.apb.max_gap = 0
    first = bench.apb_submit(WT_DATA, True, low, at=start + 1)
    second = bench.apb_submit(WT_DATA, True, low)
    await second.event.wait()
    bench.apb.max_gap = 1
    while len(bench.round0s) == headers:
        await bench.run_cycles(1)
    await bench.drain()
    bench.sync()
    header, _, _, verdict = bench.round0s[-1]
    if first.setup_cycle != header + 1 or long_packet.accepted[1] != header + 1:
        bench.fail(f"stimulus: header in {header}, first payload beat in "
                   f"{long_packet.accepted[1]}, write set up in "
                   f"{first.setup_cycle}")
    expect(bench, "round 0 verdict", verdict,
           ROUND0_LATCHED if CIRCUIT_DECODE else ROUND0_REJECT)
    expect(bench, "(refused, refused) of writes set up in the latch cycle "
           "and the one after", (first.err, second.err),
           (int(CIRCUIT_DECODE), 0))
    expect(bench, "live counts after the length drop",
           (await state(bench)) >> 8, 0)

    # the bank, loaded again, serves a whole experiment
    for basis in range(BASES):
        await load_bank(bench, basis, 0, bank_words(bench))
    exp = generate(d, 2, 0.0, seed=bench.seed)
    bench.send(packets_of(exp, period, label="after the drop"))
    while len(bench.round0s) == headers + 1:
        await bench.run_cycles(1)
    await bench.run_cycles(16)
    expect(bench, "live count of bank 0 while the experiment runs",
           (await state(bench)) >> 8 & 0xF, int(CIRCUIT_DECODE))
    await bench.drain()
    expect(bench, "live counts at the end", (await state(bench)) >> 8, 0)
    expect(bench, "experiments", bench.sb.tally["experiments"],
           int(CIRCUIT_DECODE))
    bench.sync()


@cocotb.test()
async def test_experiment_after_table(dut):
    """A phenomenological experiment at d = 5 right after a full table load,
    with WT_DATA reads and writes and WT_STATE reads running through it, is
    decoded bit-exactly at exactly L. Every table read meets dispatches and
    still has exactly one wait state, because no dispatch reads the table
    in this release."""
    bench = await new_bench(dut, "test_experiment_after_table", 7)
    rng = bench.rng
    d = min(5, D_MAX)
    xcfg = scaled_cfg(d)
    await bench.configure(xcfg)
    await access(bench, "WT_ADDR", True, 0)
    for _ in range(BASES * BANKS * VPL):
        await write_word(bench, random_word(rng))
    expect(bench, "WT_STATE after the load", await state(bench), 0xF)
    exp = generate(d, 3 * xcfg.period + 2, 0.01, seed=bench.seed)
    packets = bench.send_experiment(exp, xcfg, gap=0.2)
    reads = 0
    while bench.syn.busy() or not bench.sb.idle():
        choice = rng.random()
        if choice < 0.5:
            await access(bench, "WT_DATA")
            reads += 1
        elif choice < 0.6:
            await state(bench)
        elif choice < 0.8:
            await access(bench, "WT_ADDR", True,
                         addr_value(rng.getrandbits(1), rng.getrandbits(1),
                                    rng.randrange(VPL), 0))
            await write_word(bench, random_word(rng))
        else:
            await bench.run_cycles(rng.randrange(1, 64))
    await bench.drain()
    waits = {op.done_cycle - op.setup_cycle - 1 for op, want in
             bench.table_log if op.addr == WT_DATA and not op.write}
    bench.log.info("%d table reads in traffic, wait states %s", reads, waits)
    expect(bench, "wait states of table reads in traffic", waits, {1})
    expect(bench, "experiments", bench.sb.tally["experiments"], 1)
    expect(bench, "accepted packets", sum(bool(p.accepted) for p in packets),
           len(packets))
    await bench.check_counters(exact_drop=0)
    bench.sync()


# =============================================================================
# Random table traffic with resets
# =============================================================================

# transfers of the random test, and the resets it places among them
RANDOM_OPS = 2400
RANDOM_RESETS = (("core", 500), ("apb", 1100), ("core", 1500), ("apb", 1900))


def random_transfers(bench, rng):
    """(register, write, data, pstrb) of random transfers: now and then a
    whole bank loaded in one burst, otherwise one transfer biased toward
    valid pairs, so that banks get loaded and refusals stay frequent."""
    roll = rng.random()
    if roll < 0.02:
        basis, bank = rng.getrandbits(1), rng.getrandbits(1)
        burst = [("WT_ADDR", True, addr_value(basis, bank, 0, 0), 0xF)]
        for _ in range(VPL):
            low, top = halves(random_word(rng))
            burst += [("WT_DATA", True, low, 0xF), ("WT_DATA", True, top, 0xF)]
        return burst
    if roll < 0.08:
        slot = rng.randrange(VPL) if rng.random() < 0.8 else \
            rng.choice((VPL, 0xFF))
        return [("WT_ADDR", True, addr_value(rng.getrandbits(1),
                                             rng.getrandbits(1), slot,
                                             rng.getrandbits(1)), 0xF)]
    if roll < 0.09:
        return [("WT_ADDR", True, rng.getrandbits(32), rng.randrange(16))]
    if roll < 0.18:
        return [(rng.choice(("WT_ADDR", "WT_STATE", "GRAPH", "WEIGHT_BANK",
                             "STATUS")), False, 0, 0)]
    if roll < 0.22:
        return [(rng.choice(("GRAPH", "WEIGHT_BANK", "WT_STATE")), True,
                 rng.getrandbits(32), rng.randrange(16))]
    if roll < 0.42:
        return [("WT_DATA", False, 0, 0)]
    half = bench.table.addr & 1
    data = halves(random_word(rng))[half]
    if half:
        data |= rng.getrandbits(28) << 4
    if rng.random() < 0.1:
        # one weight field at zero
        field = rng.choice((0,) if half else (0, 1, 2, 3, 4, 5, 6, 7))
        data &= ~(0xF << (4 * field))
    strb = 0xF if rng.random() < 0.95 else rng.randrange(15)
    return [("WT_DATA", True, data, strb)]


@cocotb.test()
async def test_table_random(dut):
    """Random table transfers back to back or with gaps: WT_ADDR writes to
    valid and invalid slots and with any pstrb, pairs of WT_DATA writes
    with zero fields and partial pstrb now and then, reads of every table
    register, GRAPH and WEIGHT_BANK writes, with two core resets and two APB
    resets placed among them. Every transfer is checked against the model
    (read data, pslverr and completion cycle), and the banks are read back
    whole at the end."""
    bench = await new_bench(dut, "test_table_random", 10)
    rng = bench.rng
    bench.apb.max_gap = 2
    resets = dict((n, which) for which, n in RANDOM_RESETS)
    refusals = {}
    loaded = set()
    n = 0
    while n < RANDOM_OPS:
        transfers = random_transfers(bench, rng)
        if any(k in resets for k in range(n, n + len(transfers))):
            which = resets[min(k for k in range(n, n + len(transfers))
                               if k in resets)]
            fall = bench.cycle + rng.randrange(2, 6)
            bench.pulse_reset(which, fall, RESET_LENGTH + rng.randrange(4))
            bench.apb.max_gap = rng.randrange(3)
        for name, write, data, strb in transfers:
            op = await access(bench, name, write, data, strb)
            reason = getattr(op, "model", None)
            if reason is not None and reason.refusal:
                key = reason.refusal.split(" ")[0]
                refusals[key] = refusals.get(key, 0) + 1
            if name == "WT_STATE" and not write:
                loaded.add(op.rdata & 0xF)
        n += len(transfers)
    await bench.wait_cycle(bench.cycle + 64)
    await bench.wait_core_ready()
    bench.log.info("refusals by kind: %s, loaded bits read %s", refusals,
                   sorted(loaded))
    for basis in range(BASES):
        for bank in range(BANKS):
            for slot in range(VPL):
                seen, _ = await read_word(bench, basis, bank, slot)
                want = bench.table.stored(basis, bank, slot)
                expect(bench, f"{'XZ'[basis]} bank {bank} slot {slot}", seen,
                       want)
    if len(refusals) < 4 or max(loaded) == 0:
        bench.fail(f"stimulus: refusals of only {sorted(refusals)} kinds, "
                   f"loaded bits read {sorted(loaded)}")
    bench.sync()


# =============================================================================
# Model checks
# =============================================================================

def model_write(table, data, strb=0xF, setup=0):
    return table.access(Access(WT_DATA, True, data, strb, setup))


def test_model_load_order():
    """8 * VPL writes from address 0 load the banks in the order X 0, X 1,
    Z 0, Z 1, and the address wraps to 0."""
    table = WeightTable(D_MAX)
    seen = []
    for n in range(table.addresses):
        basis, bank, slot, half = addr_fields(table.addr)
        seen.append((basis, bank))
        data = 0x1111_1111 if half == 0 else 0x1
        assert model_write(table, data).err == 0
    assert table.addr == 0
    assert table.loaded_bits() == 0xF
    runs = [seen[n] for n in range(0, len(seen), 2 * VPL)]
    assert runs == [(0, 0), (0, 1), (1, 0), (1, 1)]


def test_model_refusals():
    """Zero weights, half 1 alone and a live bank are refused."""
    table = WeightTable(D_MAX)
    assert model_write(table, 0x1111_1101).err == 1
    assert model_write(table, 0x1111_1011).err == 0
    assert model_write(table, 0xFFFF_FFF0).err == 1
    table.addr = addr_value(0, 0, 0, 1)
    assert model_write(table, 0x1).err == 1
    assert field_of(0x1111_1011, FIELD_UNUSED) == 0
    live = WeightTable(D_MAX, circuit_taken=True)
    live.written = {(b, 1, s) for b in range(BASES) for s in range(VPL)}
    assert live.round0(100, 1, 1) == ROUND0_LATCHED
    live.addr = addr_value(0, 1, 0, 0)
    # the latch in 101 refuses every write that completes from 101 on
    assert not live.refusal(Access(WT_DATA, True, 0x1111_1111, setup=99))
    assert live.refusal(Access(WT_DATA, True, 0x1111_1111, setup=100))
    assert live.access(Access(WT_DATA, True, 0x1111_1111, setup=101)).err
    assert live.access(Access(WT_DATA, True, 0x1111_1111, setup=102)).err
    live.release(200, 1)
    assert live.access(Access(WT_DATA, True, 0x1111_1111, setup=200)).err
    assert not live.access(Access(WT_DATA, True, 0x1111_1111,
                                  setup=201)).err
    assert WeightTable(D_MAX).round0(5, 1, 0) == ROUND0_REJECT


# =============================================================================
# Builds
# =============================================================================

WEIGHT_TESTS = ["test_table_registers", "test_table_full_load",
                "test_table_refusals", "test_table_loaded_state",
                "test_table_core_reset", "test_circuit_round0",
                "test_circuit_restart", "test_round0_meets_writes",
                "test_round0_length_drop", "test_experiment_after_table",
                "test_table_random"] + \
    [f"test_table_apb_caught/kind={kind}" for kind in CAUGHT]

# Tests that fail on the current RTL, with their known issues
KNOWN_ISSUES = {}

BUILDS = TopBuilds("test_top_weights", {
    "dmax5": (5, 4, WEIGHT_TESTS),
}, known=KNOWN_ISSUES)

globals().update(BUILDS.pytest_functions())
