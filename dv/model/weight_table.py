# =============================================================================
# weight_table.py : weight table registers, loaded state and live counts
# =============================================================================

import re
from dataclasses import dataclass, field
from pathlib import Path

from .constants import PKG_PATH, Cfg

# Register offsets
GRAPH = 0x074
WEIGHT_BANK = 0x078
WT_ADDR = 0x07C
WT_DATA = 0x080
WT_STATE = 0x084
TABLE_REGS = {"GRAPH": GRAPH, "WEIGHT_BANK": WEIGHT_BANK, "WT_ADDR": WT_ADDR,
              "WT_DATA": WT_DATA, "WT_STATE": WT_STATE}

# WT_ADDR fields
ADDR_HALF = 1 << 0
ADDR_SLOT_SHIFT = 1
ADDR_SLOT_MASK = 0xFF << ADDR_SLOT_SHIFT
ADDR_BANK_SHIFT = 9
ADDR_BASIS_SHIFT = 10
ADDR_MASK = 0x7FF

# WT_STATE fields
STATE_COUNT_SHIFT = (8, 12)
COUNT_MASK = 0xF

# Table word
FIELDS = 9
FIELD_W = 4
FIELD_UNUSED = 2
HALF0_MASK = 0xFFFF_FFFF
HALF1_MASK = 0xF
BANKS = 2
BASES = 2

def read_circuit_decode(path=PKG_PATH):
    """Whether the build takes circuit-level experiments (the package's
    CircuitDecode bit)."""
    match = re.search(r"localparam\s+bit\s+CircuitDecode\s*=\s*1'b([01])",
                      Path(path).read_text())
    if match is None:
        raise ValueError("CircuitDecode not found in the package")
    return match.group(1) == "1"


CIRCUIT_DECODE = read_circuit_decode()

# Outcomes of a circuit-level round 0
ROUND0_PHENOMENOLOGICAL = "phenomenological"
ROUND0_REJECT = "reject"
ROUND0_LATCHED = "latched"


def byte_mask(strb):
    return sum(0xFF << (8 * n) for n in range(4) if (strb >> n) & 1)


def addr_value(basis, bank, slot, half):
    return (basis << ADDR_BASIS_SHIFT) | (bank << ADDR_BANK_SHIFT) \
        | (slot << ADDR_SLOT_SHIFT) | half


def addr_fields(value):
    """(basis, bank, slot, half) of a WT_ADDR value."""
    return ((value >> ADDR_BASIS_SHIFT) & 1, (value >> ADDR_BANK_SHIFT) & 1,
            (value & ADDR_SLOT_MASK) >> ADDR_SLOT_SHIFT, value & ADDR_HALF)


def field_of(word, index):
    return (word >> (FIELD_W * index)) & ((1 << FIELD_W) - 1)


def word_of(fields):
    word = 0
    for index, value in enumerate(fields):
        word |= (value & 0xF) << (FIELD_W * index)
    return word


def halves(word):
    """The two WT_DATA values that carry a table word."""
    return word & HALF0_MASK, (word >> 32) & HALF1_MASK


def weights_valid(half, data):
    """Every weight field of the half is 1 to 15; field 2 is free."""
    if half:
        return field_of(data, 0) != 0
    return all(field_of(data, n) for n in range(8) if n != FIELD_UNUSED)


@dataclass
class Outcome:
    rdata: int
    err: int
    waits: int
    refusal: str = ""


@dataclass
class Access:
    """One APB transfer as the table sees it: the setup cycle, whether the
    core was closed in the cycle that judges it, and whether the APB fence
    or reset held its access phase."""
    addr: int
    write: bool
    data: int = 0
    strb: int = 0xF
    setup: int = 0
    closed: bool = False
    held: bool = False


@dataclass
class CountStep:
    cycle: int             # the count changes at the end of this cycle
    bank: int
    delta: int


@dataclass
class WeightTable:
    """Weight table of both bases with GRAPH, WEIGHT_BANK, WT_ADDR, WT_DATA
    and WT_STATE, as the specification's section Weight table gives them.

    Events must be given in cycle order. The transfers that complete in
    the cycle of a round-0 header come before it, because the bank of a
    header accepted in cycle t is checked, latched and counted in cycle
    t + 1 and sees the writes completed up to t. circuit_taken follows the
    build's CircuitDecode bit. Without it every circuit-level round 0 is
    rejected as an invalid configuration."""
    d_max: int
    circuit_taken: bool = CIRCUIT_DECODE
    words: dict = field(default_factory=dict)
    written: set = field(default_factory=set)
    graph: int = 0
    bank: int = 0
    addr: int = 0
    paired: bool = False
    pending: int = 0
    steps: list = field(default_factory=list)
    latches: list = field(default_factory=list)

    def __post_init__(self):
        self.vpl = Cfg(self.d_max).VPL

    # ------------------------------------------------------------- geometry

    @property
    def addresses(self):
        """WT_DATA transfers that cover the four banks once."""
        return BASES * BANKS * self.vpl * 2

    def linear(self, value):
        basis, bank, slot, half = addr_fields(value)
        return ((basis * BANKS + bank) * self.vpl + slot) * 2 + half

    def from_linear(self, index):
        index %= self.addresses
        half = index & 1
        slot = (index >> 1) % self.vpl
        bank_index = (index >> 1) // self.vpl
        return addr_value(bank_index // BANKS, bank_index % BANKS, slot, half)

    def advance(self, value):
        return self.from_linear(self.linear(value) + 1)

    # ---------------------------------------------------------------- state

    def loaded(self, basis, bank):
        return all((basis, bank, slot) in self.written
                   for slot in range(self.vpl))

    def loaded_bits(self):
        return sum(1 << (2 * basis + bank) for basis in range(BASES)
                   for bank in range(BANKS) if self.loaded(basis, bank))

    def count(self, bank, cycle):
        """Count of a bank as the core drives it in a cycle: every change at
        the end of an earlier cycle applied."""
        value = 0
        for step in sorted(self.steps, key=lambda s: s.cycle):
            if step.bank == bank and step.cycle < cycle:
                value = 0 if step.delta is None else value + step.delta
        return value

    def stored(self, basis, bank, slot):
        """The word a read returns: 0 while the word is not written."""
        if (basis, bank, slot) not in self.written:
            return 0
        return self.words[(basis, bank, slot)]

    # --------------------------------------------------------------- events

    def apb_reset(self):
        """Registers to reset values and every written bit cleared. The
        words, the counts and the bank of a running experiment are kept."""
        self.graph = 0
        self.bank = 0
        self.addr = 0
        self.paired = False
        self.written.clear()

    def core_reset(self, cycle):
        """Both counts cleared from the cycle after this one. The records of
        the live experiments are cut, so their releases never come."""
        self.steps = [s for s in self.steps if s.cycle <= cycle]
        for bank in range(BANKS):
            self.steps.append(CountStep(cycle, bank, None))

    def round0(self, cycle, graph, bank):
        """A round-0 header accepted in this cycle with the latched GRAPH
        and WEIGHT_BANK, every transfer completed up to this cycle applied.
        Returns its outcome. The latch and the count step fall in the next
        cycle."""
        if not graph:
            return ROUND0_PHENOMENOLOGICAL
        if not self.circuit_taken:
            return ROUND0_REJECT
        if not all(self.loaded(basis, bank) for basis in range(BASES)):
            return ROUND0_REJECT
        self.latches.append((cycle + 1, bank))
        self.steps.append(CountStep(cycle + 1, bank, 1))
        return ROUND0_LATCHED

    def release(self, cycle, bank):
        """Final record of a latched experiment released, or its round-0
        packet dropped for its length, in this cycle."""
        self.steps.append(CountStep(cycle, bank, -1))

    # -------------------------------------------------------------- access

    def state_word(self, cycle):
        """WT_STATE read that completes in cycle: the loaded bits as the
        register file held them in the cycle before, the counts as the core
        drove them two cycles before."""
        word = self.loaded_bits()
        for bank in range(BANKS):
            word |= min(self.count(bank, cycle - 2), COUNT_MASK) \
                << STATE_COUNT_SHIFT[bank]
        return word

    def access(self, op, done=None):
        """Outcome of one transfer to a table register, its effects applied.
        done is the completion cycle, used by WT_STATE reads."""
        if op.addr == WT_DATA:
            return self._data(op)
        if op.addr == WT_ADDR:
            if op.write:
                self.paired = False
                keep = self.addr & ~byte_mask(op.strb)
                self.addr = (keep | (op.data & byte_mask(op.strb))) \
                    & ADDR_MASK
                return Outcome(0, 0, 0)
            return Outcome(self.addr, 0, 0)
        if op.addr in (GRAPH, WEIGHT_BANK):
            name = "graph" if op.addr == GRAPH else "bank"
            if op.write:
                if op.strb & 1:
                    setattr(self, name, op.data & 1)
                return Outcome(0, 0, 0)
            return Outcome(getattr(self, name), 0, 0)
        if op.addr == WT_STATE:
            if op.write:
                return Outcome(0, 0, 0)
            cycle = done if done is not None else op.setup + 1
            return Outcome(self.state_word(cycle), 0, 0)
        raise ValueError(f"0x{op.addr:03x} is not a table register")

    def refusal(self, op):
        """Why a WT_DATA transfer is refused, or an empty string."""
        basis, bank, slot, half = addr_fields(self.addr)
        if op.closed:
            return "core closed"
        if slot >= self.vpl:
            return f"slot {slot} past VPL {self.vpl}"
        if op.held:
            return "held by the APB fence"
        if not op.write:
            return ""
        if self.count(bank, op.setup) != 0:
            return f"bank {bank} live"
        if (op.setup, bank) in self.latches:
            return f"bank {bank} latched in the setup cycle"
        if (op.setup + 1, bank) in self.latches:
            return f"bank {bank} latched in the completing cycle"
        if op.strb != 0xF:
            return f"pstrb {op.strb:x}"
        if not weights_valid(half, op.data):
            return "zero weight"
        if half and not self.paired:
            return "half 1 without its half 0"
        return ""

    def _data(self, op):
        reason = self.refusal(op)
        paired = self.paired
        self.paired = False
        if reason:
            return Outcome(0, 1, 0, reason)
        basis, bank, slot, half = addr_fields(self.addr)
        key = (basis, bank, slot)
        self.addr = self.advance(self.addr)
        if not op.write:
            word = self.stored(*key)
            value = (word >> 32) & HALF1_MASK if half else word & HALF0_MASK
            return Outcome(value, 0, 1)
        if half == 0:
            self.pending = op.data & HALF0_MASK
            self.written.discard(key)
            self.paired = True
        else:
            assert paired
            self.words[key] = self.pending | ((op.data & HALF1_MASK) << 32)
            self.written.add(key)
        return Outcome(0, 0, 0)
