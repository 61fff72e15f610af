# =============================================================================
# sbq_env.py : top-level drivers, monitors and scoreboard
# =============================================================================

import json
import os
import random
import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import (Event, FallingEdge, First, ReadOnly, Timer,
                             ValueChange)
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import sbq_runner  # noqa: E402
from model.constants import (  # noqa: E402
    BASIS_X, KIND_A, RESET_FENCE, ROUND_W, Cfg, ceil64)
from model.experiment import (  # noqa: E402
    XCfg, StreamModel, epoch_windows, predict_record, residual_syndrome,
    scaled_rates)
from model.flag_noise import (  # noqa: E402
    FlagNoiseGenerator, FlagRates)
from model.flags import closing_section, round_section  # noqa: E402
from model.noise import NoiseGenerator  # noqa: E402
from model.record import (  # noqa: E402
    FLAG_DUPLICATED, FLAG_MISMATCH, FLAG_NOT_DECODED,
    FLAG_OVERFLOW, FLAG_VOTED, record_beats)

CLOCK_PS = 2000
ROUND_MASK = (1 << ROUND_W) - 1

# Cycles from a reset pin edge until the domain behind it has reacted:
# synchronizer, fence and the flop that drives the internal reset.
RESET_GRACE = 3 + RESET_FENCE + 2

# Cycles from a reset pin edge until the fence of its domain rises, and from
# the pin rising until the fence drops
FENCE_RISE = 3
FENCE_DROP = FENCE_RISE + RESET_FENCE

# =============================================================================
# Register map
# =============================================================================

REG = {
    "ID": 0x000, "BUILD": 0x004, "DIST": 0x008, "WINDOW": 0x00C,
    "LATENCY": 0x010, "BUDGET": 0x014, "WEIGHT": 0x018, "BASIS": 0x01C,
    "ENG_EN": 0x020, "ENG_RETIRE": 0x024, "ENG_RETIRED": 0x028,
    "ENG_READY": 0x02C, "STATUS": 0x030, "IRQ_EN": 0x034, "LIVE": 0x038,
    "CNT_CLEAR": 0x03C, "CNT_WINDOWS": 0x040, "CNT_DUPLICATED": 0x044,
    "CNT_VOTED": 0x048, "CNT_OVERFLOW": 0x04C, "CNT_NOT_DECODED": 0x050,
    "CNT_MISMATCH": 0x054, "CNT_LATE": 0x058, "CNT_ABORT": 0x05C,
    "CNT_DROP": 0x060, "LAST_ERR": 0x070, "GRAPH": 0x074,
    "WEIGHT_BANK": 0x078, "WT_ADDR": 0x07C, "WT_DATA": 0x080,
    "WT_STATE": 0x084, "FLAGS": 0x088,
}
ID_VALUE = 0x5342_5101
STATUS_BIT = {"abort": 0, "drop": 1, "reject": 2, "overflow": 3,
              "not_decoded": 4, "mismatch": 5, "retired": 6, "late": 7,
              "backstop": 8}
COUNTERS = ["CNT_WINDOWS", "CNT_DUPLICATED", "CNT_VOTED", "CNT_OVERFLOW",
            "CNT_NOT_DECODED", "CNT_MISMATCH", "CNT_LATE", "CNT_ABORT",
            "CNT_DROP"]
STATUS_ALL = (1 << len(STATUS_BIT)) - 1
COUNT_ALL = (1 << len(COUNTERS)) - 1


def byte_mask(strb):
    return sum(0xFF << (8 * n) for n in range(4) if (strb >> n) & 1)


class RegShadow:
    """Configuration registers as written by the bench."""

    def __init__(self, d_max, engines):
        dist = min(11, d_max)
        self.defaults = {
            "DIST": dist, "WINDOW": (dist << 8) | dist, "LATENCY": 10_560,
            "BUDGET": 5_000, "WEIGHT": 0x0202, "BASIS": 0,
            "ENG_EN": (1 << engines) - 1, "IRQ_EN": 0, "GRAPH": 0,
            "WEIGHT_BANK": 0, "FLAGS": 0,
        }
        self.masks = {
            "DIST": 0x1F, "WINDOW": 0x1F1F, "LATENCY": 0xF_FFFF,
            "BUDGET": 0xFFFF, "WEIGHT": 0x0F0F, "BASIS": 0x3,
            "ENG_EN": (1 << engines) - 1, "IRQ_EN": 0x1FF, "GRAPH": 0x1,
            "WEIGHT_BANK": 0x1, "FLAGS": 0x1,
        }
        self.names = {REG[n]: n for n in self.defaults}
        self.history = []
        self.reset()

    def _record(self, k):
        self.history.append((k, dict(self.values)))
        del self.history[:-8]

    def reset(self, k=None):
        self.values = dict(self.defaults)
        self._record(k)

    def write(self, addr, data, strb, k=None):
        name = self.names.get(addr)
        if name is None:
            return
        keep = self.values[name] & ~byte_mask(strb)
        self.values[name] = (keep | (data & byte_mask(strb))) \
            & self.masks[name]
        self._record(k)

    def core_view(self, k):
        """The configuration as the core sees it in cycle k: it passes one
        flop, so only changes made in cycle k - 2 or earlier."""
        view = self.history[0][1]
        for cycle, values in self.history:
            if cycle is None or cycle <= k - 2:
                view = values
        return view

    def xcfg(self, k=None):
        v = self.values if k is None else self.core_view(k)
        return XCfg(d=v["DIST"] & 0x1F, c=v["WINDOW"] & 0x1F,
                    u=(v["WINDOW"] >> 8) & 0x1F, w_space=v["WEIGHT"] & 0xF,
                    w_time=(v["WEIGHT"] >> 8) & 0xF, latency=v["LATENCY"],
                    budget=v["BUDGET"], init_basis=v["BASIS"] & 1,
                    readout_basis=(v["BASIS"] >> 1) & 1, graph=v["GRAPH"],
                    weight_bank=v["WEIGHT_BANK"], flags=v["FLAGS"])


def config_writes(xcfg):
    """Register writes that program an experiment configuration."""
    return [
        (REG["DIST"], xcfg.d),
        (REG["WINDOW"], xcfg.c | (xcfg.u << 8)),
        (REG["LATENCY"], xcfg.latency),
        (REG["BUDGET"], xcfg.budget),
        (REG["WEIGHT"], xcfg.w_space | (xcfg.w_time << 8)),
        (REG["BASIS"], xcfg.init_basis | (xcfg.readout_basis << 1)),
    ]


def scaled_cfg(d, budget_floor=0, **changes):
    """Configuration at the scaled test rates of distance d."""
    _, latency, budget = scaled_rates(d)
    base = dict(d=d, c=d, u=d, latency=latency,
                budget=max(budget, budget_floor))
    base.update(changes)
    return XCfg(**base)


# =============================================================================
# Stimulus
# =============================================================================

@dataclass
class Packet:
    beats: list
    lasts: list = None
    at: int = None          # earliest cycle of the first beat
    gap: float = 0.0        # chance of an idle cycle before a later beat
    tag: object = None
    label: str = ""
    accepted: list = field(default_factory=list)
    markers: list = None    # s_axis_syn_tuser[0] per beat, header only if None

    def last(self, n):
        if self.lasts is None:
            return int(n == len(self.beats) - 1)
        return self.lasts[n]

    def marker(self, n):
        if self.markers is None:
            return int(n == 0)
        return self.markers[n]


@dataclass
class Tag:
    """Generated experiment behind a packet, for the end-of-experiment
    checks. clean is cleared when a test edits the packets."""
    exp: object
    seed: int
    p: float
    q: float
    clean: bool = True


def generate(d, rounds, p, q=None, seed=1, init_basis=BASIS_X,
             readout_basis=None, stamp0=None):
    """A noisy experiment from the model's noise generator."""
    gen = NoiseGenerator(d, p, q, seed=seed)
    if stamp0 is None:
        stamp0 = int(gen.rng.integers(0, 1 << 47))
    exp = gen.experiment(rounds, init_basis=init_basis,
                         readout_basis=readout_basis, first_stamp=stamp0,
                         stamp_step=int(gen.rng.integers(1, 5000)))
    exp.tag = Tag(exp, seed, p, gen.q)
    return exp


def packets_of(exp, period, start=0, gap=0.0, closing=True, label="exp"):
    """Packets of an experiment, one per round period from `start`
    (relative cycles; the bench adds the current cycle)."""
    out = []
    count = len(exp.packets) if closing else len(exp.packets) - 1
    for n in range(count):
        kind = "closing" if n == exp.rounds else f"round {exp.indices[n]}"
        out.append(Packet(list(exp.packets[n]), at=start + n * period,
                          gap=gap, tag=exp.tag, label=f"{label} {kind}"))
    return out


# =============================================================================
# Flag sections
# =============================================================================

def add_flag_sections(exp, data=None, measurement=None, readout=()):
    """Appends a flag section to every packet of an experiment. data and
    measurement map a round to its flagged data qubits (r, c) and
    plaquettes (basis, i, j), and readout holds the readout flags (r, c).
    Error injection repacks a packet without its section, so it must come
    first."""
    data = data or {}
    measurement = measurement or {}
    for rnd in range(exp.rounds):
        exp.packets[rnd] = exp.packets[rnd] + round_section(
            exp.d, data.get(rnd, ()), measurement.get(rnd, ()))
    exp.packets[exp.rounds] = exp.packets[exp.rounds] + closing_section(
        exp.d, readout)
    return exp


def generate_flagged(d, rounds, p, q=None, rates=FlagRates(), seed=1,
                     init_basis=BASIS_X, readout_basis=None, stamp0=None):
    """A noisy experiment with erasure and leakage flags from the model's
    flag noise generator."""
    gen = FlagNoiseGenerator(d, p, q, rates=rates, seed=seed)
    if stamp0 is None:
        stamp0 = int(gen.rng.integers(0, 1 << 47))
    exp = gen.experiment(rounds, init_basis=init_basis,
                         readout_basis=readout_basis, first_stamp=stamp0,
                         stamp_step=int(gen.rng.integers(1, 5000)))
    exp.tag = Tag(exp, seed, p, gen.q)
    return exp


# =============================================================================
# Syndrome stream driver
# =============================================================================

class SynDriver:
    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        self.queue = deque()
        self.packet = None
        self.index = 0
        self.valid = 0
        self.driven = None
        self.sent = []

    def busy(self):
        return self.packet is not None or bool(self.queue)

    def next_event(self, k):
        if self.packet is not None or self.valid:
            return k + 1
        if self.queue:
            at = self.queue[0].at
            return k + 1 if at is None else max(at, k + 1)
        return None

    def drive(self, k):
        if not self.valid:
            if self.packet is None and self.queue and (
                    self.queue[0].at is None or self.queue[0].at <= k):
                self.packet = self.queue.popleft()
                self.index = 0
            packet = self.packet
            if packet is not None:
                idle = self.index > 0 and packet.gap and \
                    self.rng.random() < packet.gap
                if not idle:
                    self.valid = 1
        state = (self.valid, self.index if self.valid else -1, id(self.packet))
        if state == self.driven:
            return
        self.driven = state
        dut = self.bench.dut
        if self.valid:
            packet = self.packet
            dut.s_axis_syn_tdata.value = packet.beats[self.index]
            dut.s_axis_syn_tlast.value = packet.last(self.index)
            dut.s_axis_syn_tuser.value = packet.marker(self.index)
            dut.s_axis_syn_tvalid.value = 1
        else:
            dut.s_axis_syn_tvalid.value = 0
            dut.s_axis_syn_tdata.value = self.rng.getrandbits(64)
            dut.s_axis_syn_tlast.value = self.rng.getrandbits(1)
            dut.s_axis_syn_tuser.value = self.rng.getrandbits(1)

    def sample(self, k, tready):
        """Returns (beat, last, marker, packet, index) of a beat accepted
        at edge k."""
        if not (self.valid and tready):
            return None
        packet = self.packet
        n = self.index
        packet.accepted.append(k)
        self.valid = 0
        self.index += 1
        if self.index == len(packet.beats):
            self.sent.append(packet)
            self.packet = None
        return packet.beats[n], packet.last(n), packet.marker(n), packet, n


# =============================================================================
# APB driver
# =============================================================================

@dataclass
class ApbOp:
    addr: int
    write: bool
    data: int = 0
    strb: int = 0xF
    at: int = None
    event: Event = None
    rdata: int = None
    err: int = None
    setup_cycle: int = None
    done_cycle: int = None
    # the master drops the transfer in this cycle, as when its reset falls
    abandon: int = None


class ApbDriver:
    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        self.queue = deque()
        self.op = None
        self.phase = None
        self.gap = 0
        self.max_gap = 2
        self.done = []

    def busy(self):
        return self.op is not None or bool(self.queue)

    def next_event(self, k):
        if self.op is not None or self.gap:
            return k + 1
        if self.queue:
            at = self.queue[0].at
            return k + 1 if at is None else max(at, k + 1)
        return None

    def submit(self, op):
        op.event = Event()
        self.queue.append(op)
        return op

    def drive(self, k):
        dut = self.bench.dut
        op = self.op
        if op is not None and op.abandon is not None and k >= op.abandon:
            self.op = None
            self.phase = None
            dut.psel_i.value = 0
            dut.penable_i.value = 0
            op.event.set()
            return
        if self.phase == "setup":
            self.phase = "access"
            dut.penable_i.value = 1
            return
        if self.phase == "access":
            return
        if self.gap:
            self.gap -= 1
        elif self.queue and (self.queue[0].at is None
                             or self.queue[0].at <= k):
            op = self.op = self.queue.popleft()
            op.setup_cycle = k
            self.phase = "setup"
            dut.psel_i.value = 1
            dut.penable_i.value = 0
            dut.paddr_i.value = op.addr
            dut.pwrite_i.value = int(op.write)
            dut.pwdata_i.value = op.data if op.write else \
                self.rng.getrandbits(32)
            dut.pstrb_i.value = op.strb if op.write else 0
            dut.pprot_i.value = self.rng.getrandbits(3)
            return
        dut.psel_i.value = 0
        dut.penable_i.value = 0

    def sample(self, k, pready, prdata, pslverr):
        if self.phase != "access" or not pready:
            return None
        op = self.op
        op.done_cycle = k
        op.err = pslverr
        op.rdata = prdata
        self.op = None
        self.phase = None
        self.gap = self.rng.randint(0, self.max_gap)
        self.done.append(op)
        op.event.set()
        return op


# =============================================================================
# Commit stream sink and strobe monitor
# =============================================================================

@dataclass
class Observed:
    present: int
    beats: list = field(default_factory=list)
    first_transfer: int = None
    end: int = None


class CmtSink:
    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        self.ready_prob = 1.0
        self.stalls = []           # (first, last) cycles of forced tready low
        self.tready = None
        self.record = None
        self.pending = None        # beat presented and not yet transferred
        self.strobes = []

    def active(self):
        return self.record is not None or self.pending is not None

    def next_event(self, k):
        if self.active():
            return k + 1
        nxt = None
        for first, last in self.stalls:
            for edge in (first, last + 1):
                if edge > k and (nxt is None or edge < nxt):
                    nxt = edge
        return nxt

    def drive(self, k):
        ready = 1
        if any(first <= k <= last for first, last in self.stalls):
            ready = 0
        elif self.ready_prob < 1.0 and self.rng.random() >= self.ready_prob:
            ready = 0
        if ready != self.tready:
            self.tready = ready
            self.bench.dut.m_axis_cmt_tready.value = ready

    def cut(self):
        """Core reset: a record in progress is never completed."""
        self.record = None
        self.pending = None


# =============================================================================
# Scoreboard
# =============================================================================

@dataclass
class Expect:
    ec: object
    release: int
    strobe: int = None
    flip: int = None
    optional: bool = False
    record: Observed = None


class Scoreboard:
    def __init__(self, bench):
        self.bench = bench
        self.cfg = bench.cfg
        self.queue = []            # expectations in release order
        self.unstrobed = []
        self.releases = []
        self.bus_free = -1         # last edge of the previous record
        self.tally = dict(records=0, sections=0, duplicated=0, voted=0,
                          overflow=0, not_decoded=0, mismatch=0, late=0,
                          aborts=0, experiments=0)
        self.allow_mismatch = False
        self.full_limit = False
        self.allow_not_decoded = False
        self.allow_lost = False
        # sections that must not carry their own not-decoded flag
        self.require_decoded = ()
        # flags an A window passes to the B or F sections that take its
        # crossing masks
        self.carry = FLAG_OVERFLOW | FLAG_NOT_DECODED | FLAG_MISMATCH
        self.a_flags = {}
        self.sections_of = {}
        self.logical_failures = 0
        self.residual_checked = 0
        self.checked = []

    # --------------------------------------------------------------- epochs

    def expect(self, ec):
        release = ec.release
        bench = self.bench
        if release <= bench.cycle:
            bench.fail(f"{ec.name}: release cycle {release} not after its "
                       f"close {ec.t_close}")
        for other in self.releases:
            if abs(other - release) < self.cfg.REL_GAP:
                bench.fail(f"{ec.name}: release cycle {release} is within "
                           f"REL_GAP {self.cfg.REL_GAP} of the one at "
                           f"{other}")
        self.releases.append(release)
        self.releases = [r for r in self.releases
                         if r > bench.cycle - 2 * self.cfg.REL_GAP]
        item = Expect(ec, release)
        self.queue.append(item)
        self.queue.sort(key=lambda e: e.release)
        self.unstrobed.append(item)
        self.unstrobed.sort(key=lambda e: e.release)
        bench.log.info("%s closed at %d (round %d), release at %d",
                       ec.name, ec.t_close, ec.round_index, release)

    def next_release(self):
        return self.unstrobed[0].release if self.unstrobed else None

    def idle(self):
        return not self.queue

    # --------------------------------------------------------------- strobe

    def strobe(self, k, strobe, flip):
        bench = self.bench
        while self.unstrobed and self.unstrobed[0].release < k:
            item = self.unstrobed.pop(0)
            if not item.optional:
                bench.fail(f"{item.ec.name}: no strobe in release cycle "
                           f"{item.release}")
        if not strobe:
            return
        if self.unstrobed and self.unstrobed[0].release == k:
            item = self.unstrobed.pop(0)
            item.strobe = k
            item.flip = flip
            return
        if bench.in_reset_window("core", k):
            return
        bench.fail(f"flip_strobe_o in cycle {k} with no release due "
                   f"(next due {self.next_release()})")

    # --------------------------------------------------------------- record

    def present(self, k, header):
        """First beat of a record presented in cycle k."""
        bench = self.bench
        if not self.queue:
            bench.fail(f"record presented in cycle {k} with none due "
                       f"(header 0x{header:016x})")
            return None
        item = self.queue[0]

        # A record is due in its release cycle, or in the cycle after the
        # last beat of the record ahead when the sink held that one past
        # this release. Only the sink's stalls may move it.
        due = max(item.release, self.bus_free + 1)
        if k < item.release:
            bench.fail(f"{item.ec.name}: record presented in cycle {k}, "
                       f"before its release cycle {item.release}")
        elif k != due and due == item.release:
            bench.fail(f"{item.ec.name}: record presented in cycle {k}, "
                       f"not in its release cycle {item.release} although "
                       f"the stream was free from cycle {self.bus_free + 1}")
        elif k != due:
            bench.fail(f"{item.ec.name}: record presented in cycle {k}, "
                       f"{k - item.release} cycles after its release cycle "
                       f"{item.release}, where the sink's stalls allow "
                       f"{due - item.release}: the record ahead sent its "
                       f"last beat in cycle {self.bus_free}, so this one "
                       f"was due in cycle {due}")
        return item

    def complete(self, item, obs):
        self.bus_free = obs.end
        self.queue.remove(item)
        item.record = obs
        late = obs.first_transfer != item.release
        self.tally["records"] += 1
        self.tally["late"] += int(late)
        self.check_record(item, obs)

    # ------------------------------------------------------------ prediction

    def check_record(self, item, obs):
        bench = self.bench
        ec = item.ec
        d_max = self.cfg.D_MAX
        run = ec.run
        d = run.xcfg.d
        beats = obs.beats

        # observed limits, then the model at those limits
        windows = epoch_windows(ec, d_max)
        dq = ceil64(d * d)
        sb = ceil64((d * d - 1) // 2)
        positions = []
        pos = 2
        for win in windows:
            positions.append(pos)
            pos += 1 + dq + (2 * sb if win.kind == KIND_A else 0)
        length = pos
        limits = []
        for n, at in enumerate(positions):
            if at < len(beats):
                limits.append((beats[at] >> 39) & 0xFFFF)
            else:
                limits.append(run.xcfg.budget)
        # scheduling flags: consistency only
        seen_flags = [(beats[at] >> 33) & 0x3F if at < len(beats) else 0
                      for at in positions]
        for n, win in enumerate(windows):
            if win.kind == KIND_A:
                self.a_flags[(run.number, win.basis, win.k)] = seen_flags[n]

        # A window named in require_decoded ("A_2Z") must not be released
        # not decoded by itself, whatever its limit.
        for n, win in enumerate(windows):
            carried = self._carried(run, win) & FLAG_NOT_DECODED
            if win.name in self.require_decoded and not carried and \
                    seen_flags[n] & FLAG_NOT_DECODED:
                bench.fail(f"{ec.name} section {n} ({win.name}): released "
                           f"not decoded (flags {seen_flags[n]:06b}, limit "
                           f"{limits[n]}), which this test does not allow")

        # A window whose only copy belonged to an engine retired before the
        # verdict is released not decoded at its full limit, where allowed.
        lost = set()
        if self.allow_lost:
            for n, win in enumerate(windows):
                carried = self._carried(run, win) & FLAG_NOT_DECODED
                if seen_flags[n] & FLAG_NOT_DECODED and not carried:
                    lost.add(n)
        pred = predict_record(ec, d_max, limits, lost)
        rec = pred.record
        for n, sec in enumerate(rec.sections):
            seen = seen_flags[n]
            self._check_flags(item, n, windows[n], sec, seen, pred)
            sec.flags |= seen & (FLAG_DUPLICATED | FLAG_VOTED | FLAG_MISMATCH)
            sec.flags |= self._carried(run, windows[n]) & self.carry

        expected = record_beats(rec)
        labels = self._labels(windows, d)
        problems = []
        if len(beats) != length or len(expected) != length:
            problems.append(f"record length {len(beats)} beats, expected "
                            f"{length}")
        for n in range(min(len(beats), len(expected))):
            if beats[n] != expected[n]:
                problems.append(
                    f"{labels[n]}: got 0x{beats[n]:016x} expected "
                    f"0x{expected[n]:016x} (xor 0x"
                    f"{beats[n] ^ expected[n]:016x})")
        flips = rec.flips()
        if item.strobe is not None and item.flip != flips:
            problems.append(f"flip_o {item.flip} at the strobe, expected "
                            f"{flips}")
        if problems:
            bench.mismatch(item, obs, pred, problems)

        for n, sec in enumerate(rec.sections):
            own = seen_flags[n]
            self.tally["sections"] += 1
            for name, bit in (("duplicated", FLAG_DUPLICATED),
                              ("voted", FLAG_VOTED),
                              ("mismatch", FLAG_MISMATCH)):
                self.tally[name] += int(bool(own & bit))
            case = pred.windows[n]
            # a not-decoded flag carried from an A neighbour is not counted
            self.tally["not_decoded"] += int(case.not_decoded)
            self.tally["overflow"] += int(
                not case.not_decoded and bool(case.result.overflow))

            self.sections_of.setdefault(run.number, []).append(sec)
        self.checked.append((ec, rec, pred))
        bench.log.info("%s checked: %s", ec.name, ", ".join(
            f"{case.name} {seen_flags[n]:06b}" for n, case in
            enumerate(pred.windows)))
        if ec.final:
            self.tally["experiments"] += 1
            self.tally["aborts"] += int(ec.abort)
            self.end_of_experiment(run)

    def _carried(self, run, win):
        """Flags of the A neighbours whose crossing masks a B or F window
        takes."""
        if win.kind == KIND_A:
            return 0
        neighbours = [win.lower_from, win.upper_from]
        out = 0
        for a in neighbours:
            if a is not None:
                out |= self.a_flags.get((run.number, a.basis, a.k), 0)
        return out

    def _check_flags(self, item, n, win, sec, seen, pred):
        bench = self.bench
        case = pred.windows[n]
        name = (f"{item.ec.name} section {n} ({case.name}, flags "
                f"{seen:06b})")
        dup = seen & FLAG_DUPLICATED
        voted = seen & FLAG_VOTED
        carried = self._carried(item.ec.run, win)
        if (seen & FLAG_NOT_DECODED) and (dup or voted) and \
                not carried & FLAG_NOT_DECODED:
            bench.fail(f"{name}: not decoded but run on copies")
        if case.not_decoded and not self.allow_not_decoded:
            bench.fail(f"{name}: work limit {case.limit} below the dispatch "
                       f"threshold {case.threshold}, so the window was not "
                       "decoded, which this test does not expect")
        budget = item.ec.run.xcfg.budget
        if case.limit > budget:
            bench.fail(f"{name}: work limit {case.limit} above BUDGET "
                       f"{budget}")
        if self.full_limit and case.limit != budget and \
                not case.not_decoded:
            bench.fail(f"{name}: work limit {case.limit}, expected the full "
                       f"BUDGET {budget} in this light test")
        if seen & FLAG_MISMATCH:
            if not self.allow_mismatch:
                bench.fail(f"{name}: mismatch flag in a run with no fault")
            carried = self._carried(item.ec.run, win) & FLAG_MISMATCH
            if not (dup or voted or carried):
                bench.fail(f"{name}: mismatch with one copy and no flagged "
                           "A neighbour")

    def _labels(self, windows, d):
        labels = ["record header", "timestamp beat"]
        dq = ceil64(d * d)
        sb = ceil64((d * d - 1) // 2)
        for n, win in enumerate(windows):
            labels.append(f"section {n} ({win.name}) header")
            labels += [f"section {n} ({win.name}) data beat {b}"
                       for b in range(dq)]
            if win.kind == KIND_A:
                labels += [f"section {n} ({win.name}) lower crossing beat "
                           f"{b}" for b in range(sb)]
                labels += [f"section {n} ({win.name}) upper crossing beat "
                           f"{b}" for b in range(sb)]
        return labels + [f"beat {n}" for n in range(len(labels), 64)]

    # ------------------------------------------------------- per experiment

    def end_of_experiment(self, run):
        """Every round committed once, and the committed corrections of the
        readout basis reproduce the generated errors."""
        bench = self.bench
        sections = self.sections_of.get(run.number, [])
        layer_of = {index: layer for layer, index in enumerate(run.indices)}
        x = run.xcfg
        closing = run.state == "closed"
        for basis in (0, 1):
            last = run.rounds - 1
            if closing and basis == x.readout_basis:
                last = run.rounds
            covered = []
            for sec in sections:
                if sec.basis != basis:
                    continue
                first = layer_of.get(sec.first)
                end = layer_of.get(sec.last)
                if first is None or end is None or end < first:
                    bench.fail(f"exp{run.number}: section rounds "
                               f"{sec.first}..{sec.last} not of the run")
                    return
                covered.extend(range(first, end + 1))
            if sorted(covered) != list(range(last + 1)):
                twice = sorted({n for n in covered if covered.count(n) > 1})
                missing = sorted(set(range(last + 1)) - set(covered))
                bench.fail(f"exp{run.number} basis {'XZ'[basis]}: rounds "
                           f"committed twice {twice}, never {missing}")
        tag = run.tag
        if not (closing and isinstance(tag, Tag) and tag.clean):
            return
        exp = tag.exp
        if exp.rounds != run.rounds:
            return
        if exp.readout_basis != exp.init_basis and tag.q > 0:
            return
        committed = 0
        for sec in sections:
            if sec.basis != x.readout_basis:
                continue
            if sec.flags & (FLAG_OVERFLOW | FLAG_NOT_DECODED):
                return
            committed ^= sec.data_mask
        odd, logical = residual_syndrome(exp, committed)
        self.residual_checked += 1
        self.logical_failures += logical
        if odd:
            bench.fail(f"exp{run.number}: committed corrections leave "
                       f"readout-basis plaquettes {odd} odd")

    # ------------------------------------------------------------ resets

    def core_fall(self, k):
        """Expectations that can no longer be met after a core reset."""
        horizon = k + RESET_GRACE
        for item in list(self.queue):
            if item.release > horizon:
                self.queue.remove(item)
            else:
                item.optional = True
        # A strobe due before the pin fell is still owed, and none can come
        # while the core is closed.
        self.unstrobed = [e for e in self.unstrobed if e.release < k]
        for item in self.unstrobed:
            item.optional = False

    def core_rise(self, k):
        self.queue = []
        self.unstrobed = []
        self.bus_free = k


# =============================================================================
# Bench
# =============================================================================

class Bench:
    """Drives both streams and APB from one clocked loop, which runs cycle
    by cycle while anything happens and skips idle stretches."""

    def __init__(self, dut, seed, name):
        self.dut = dut
        self.seed = seed
        self.name = name
        self.d_max = int(os.environ.get("SBQ_DMAX", "11"))
        self.engines = int(os.environ.get("SBQ_ENGINES", "4"))
        self.cfg = Cfg(self.d_max, self.engines)
        self.scrub_max = (self.cfg.LAYERS_MAX + 1) * self.cfg.VPL + 64
        self.rng = random.Random(seed)
        self.log = dut._log
        self.cycle = -1
        self.t_start = None
        self.errors = []
        self.syn = SynDriver(self)
        self.apb = ApbDriver(self)
        self.sink = CmtSink(self)
        self.regs = RegShadow(self.d_max, self.engines)
        self.stream = StreamModel(self.d_max)
        self.sb = Scoreboard(self)
        self.pins = {"core": [], "apb": []}
        self.pin_level = {"core": None, "apb": None}
        self.last_fall = {"core": None, "apb": None}
        self.last_rise = {"core": None, "apb": None}
        self.waiters = []
        self.events = []
        self.in_record_item = None
        self.task = None
        self.kick = Event()

    # ---------------------------------------------------------------- start

    @classmethod
    async def create(cls, dut, seed, name, reset_cycles=10):
        bench = cls(dut, seed, name)
        await bench._start(reset_cycles)
        return bench

    async def _start(self, reset_cycles):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.presetn_i.value = 0
        dut.clk_i.value = 0
        dut.s_axis_syn_tvalid.value = 0
        dut.s_axis_syn_tdata.value = 0
        dut.s_axis_syn_tlast.value = 0
        dut.s_axis_syn_tuser.value = 0
        dut.m_axis_cmt_tready.value = 1
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        dut.paddr_i.value = 0
        dut.pwdata_i.value = 0
        dut.pstrb_i.value = 0
        dut.pprot_i.value = 0
        await sbq_runner.pre_reset(dut, resets=("rst_ni", "presetn_i"),
                                   controllers=("u_core_rst", "u_apb_rst"))
        await Timer(1, unit="ns")
        self.t_start = int(get_sim_time(unit="ps"))
        rise = 2 + reset_cycles
        self.pins = {"core": [(-1, rise)], "apb": [(-1, rise)]}
        self.pin_level = {"core": 0, "apb": 0}
        self.last_fall = {"core": -1, "apb": -1}
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_PS, unit="ps").start(
            start_high=False))
        self.task = cocotb.start_soon(self._main())
        await self.wait_cycle(rise + 1)
        await self.wait_core_ready()

    async def wait_core_ready(self, limit=None):
        """Engines scrubbed: ENG_READY shows every enabled engine."""
        limit = limit or self.scrub_max + 200
        deadline = self.cycle + limit
        enabled = self.regs.values["ENG_EN"]
        while True:
            value = await self.read("ENG_READY")
            if value & enabled == enabled:
                return
            if self.cycle > deadline:
                self.fail(f"ENG_READY 0x{value:x} after {limit} cycles, "
                          f"enabled 0x{enabled:x}")
            await self.wait_cycle(self.cycle + 64)

    async def scrub_watch(self):
        """Polls ENG_READY after a core reset. Returns the sampling cycle
        of the last read that still showed an enabled engine scrubbing."""
        # ENG_READY holds its old value while the core domain is fenced
        await self.wait_cycle(self.last_rise["core"] + RESET_GRACE)
        enabled = self.regs.values["ENG_EN"]
        deadline = self.cycle + self.scrub_max + 200
        busy = None
        while self.cycle <= deadline:
            op = await self.access(REG["ENG_READY"])
            if op.rdata & enabled == enabled:
                return busy
            # the read word is taken in the cycle before completion
            busy = op.done_cycle - 1
            await self.run_cycles(16)
        self.fail(f"engines not ready {self.scrub_max + 200} cycles after "
                  "a core reset")

    # ------------------------------------------------------------ failures

    def rerun(self):
        """Command line that runs this test again on its own."""
        node = os.environ.get("SBQ_RERUN")
        if not node:
            build = os.environ.get("SBQ_BUILD", "default")
            node = f"dv/tests/test_top.py::test_top_{build}"
        long = "SBQ_LONG=1 " if os.environ.get("SBQ_LONG") else ""
        return (f"{long}SBQ_SEED={self.seed // 1000} "
                f"SBQ_TESTCASE={self.name} python3 -m pytest -q '{node}'")

    def fail(self, message):
        text = (f"[{self.name} seed {self.seed} cycle {self.cycle}] "
                f"{message}\n  rerun: {self.rerun()}")
        self.log.error(text)
        self.errors.append(text)
        for _, event in self.waiters:
            event.set()
        raise AssertionError(text)

    def check(self):
        if self.errors:
            raise AssertionError(self.errors[0])

    def mismatch(self, item, obs, pred, problems):
        """Reports a record that differs from the model, with a replayable
        case for every window of the record."""
        ec = item.ec
        run = ec.run
        lines = [f"{ec.name} released at {item.release} (close "
                 f"{ec.t_close}, L {run.xcfg.latency}) differs from the "
                 "model:"] + [f"  {p}" for p in problems[:12]]
        tag = run.tag
        if isinstance(tag, Tag):
            lines.append(f"  experiment: generate(d={run.xcfg.d}, rounds="
                         f"{tag.exp.rounds}, p={tag.p}, q={tag.q}, seed="
                         f"{tag.seed}), {run.xcfg}")
        cases = []
        for case in pred.windows:
            got = "not decoded" if case.not_decoded else (
                f"overflow {case.result.overflow} steps {case.result.steps}")
            lines.append(
                f"  window {case.name}: limit {case.limit}, {got}; replay: "
                f"decode(Descriptor(**{case.desc.__dict__}), "
                f"{case.defects}, {self.d_max})")
            cases.append({"window": case.name, "limit": case.limit,
                          "desc": case.desc.__dict__,
                          "defects": case.defects})
        dump = {"test": self.name, "seed": self.seed, "epoch": ec.name,
                "release": item.release, "problems": problems,
                "xcfg": run.xcfg.__dict__,
                "packets": [[f"{b:016x}" for b in p] for p in run.packets],
                "observed": [f"{b:016x}" for b in obs.beats],
                "windows": cases}
        try:
            with open("top_failures.jsonl", "a") as handle:
                handle.write(json.dumps(dump) + "\n")
        except OSError:
            pass
        self.fail("\n".join(lines))

    # ------------------------------------------------------------- waiting

    async def wait_cycle(self, cycle):
        if self.cycle >= cycle:
            self.check()
            return
        event = Event()
        self.waiters.append((cycle, event))
        self.kick.set()
        await event.wait()
        self.check()

    async def run_cycles(self, n):
        await self.wait_cycle(self.cycle + n)

    async def drain(self, limit=200_000, settle=64):
        """Every packet sent, every APB access done, every expected record
        received; then a few quiet cycles."""
        deadline = self.cycle + limit
        while self.syn.busy() or self.apb.busy() or not self.sb.idle() \
                or self.sink.active():
            if self.cycle > deadline:
                self.fail(f"not drained after {limit} cycles: packets "
                          f"{len(self.syn.queue)}, records due "
                          f"{[e.ec.name for e in self.sb.queue]}")
            nxt = self.sb.queue[0].release if self.sb.queue else 0
            await self.wait_cycle(max(self.cycle + 16, nxt + 4))
        await self.run_cycles(settle)

    # --------------------------------------------------------------- APB

    async def access(self, addr, write=False, data=0, strb=0xF, at=None):
        op = self.apb_submit(addr, write, data, strb, at)
        await op.event.wait()
        self.check()
        return op

    def apb_submit(self, addr, write=False, data=0, strb=0xF, at=None):
        op = ApbOp(addr, write, data & 0xFFFF_FFFF, strb, at)
        self.kick.set()
        return self.apb.submit(op)

    async def read(self, name):
        op = await self.access(REG[name])
        if op.err:
            self.fail(f"read of {name} answered pslverr")
        return op.rdata

    async def write(self, name, data, strb=0xF):
        op = await self.access(REG[name], True, data, strb)
        if op.err:
            self.fail(f"write of {name} answered pslverr")
        return op

    async def configure(self, xcfg):
        writes = config_writes(xcfg)
        # FLAGS is written only where it changes, so that benches without
        # flags make the transfers they always made
        if xcfg.flags or self.regs.values["FLAGS"]:
            writes.append((REG["FLAGS"], xcfg.flags))
        for addr, data in writes:
            op = await self.access(addr, True, data)
            if op.err:
                self.fail(f"configuration write 0x{addr:03x} answered "
                          "pslverr")
        got = self.regs.xcfg()
        if got != xcfg:
            self.fail(f"register shadow {got} differs from {xcfg}")
        for addr, data in writes:
            op = await self.access(addr)
            if op.rdata != data:
                self.fail(f"register 0x{addr:03x} reads 0x{op.rdata:x}, "
                          f"written 0x{data:x}")

    async def counters(self):
        out = {}
        for name in COUNTERS:
            out[name] = await self.read(name)
        return out

    async def check_counters(self, exact_drop=None, windows=True):
        """Counters against the tallies of the records received since the
        last register-file reset."""
        got = await self.counters()
        tally = self.sb.tally
        expect = {
            "CNT_OVERFLOW": tally["overflow"],
            "CNT_NOT_DECODED": tally["not_decoded"],
            "CNT_LATE": tally["late"],
            "CNT_ABORT": tally["aborts"],
        }
        # whether a window released not decoded counts as one with a final
        # result is left open, so the window count is skipped then
        if windows and not tally["not_decoded"]:
            expect["CNT_WINDOWS"] = tally["sections"]
        if not self.sb.allow_mismatch:
            expect["CNT_MISMATCH"] = 0
        if exact_drop is not None:
            expect["CNT_DROP"] = exact_drop
        wrong = {n: (got[n], v) for n, v in expect.items() if got[n] != v}
        # a section may show a copy flag that its own run does not count
        # (flags carried from A neighbours, extra copies preempted), so the
        # copy counters are bounded by the flags only
        for name, key in (("CNT_DUPLICATED", "duplicated"),
                          ("CNT_VOTED", "voted")):
            if got[name] > tally[key]:
                wrong[name] = (got[name], f"at most {tally[key]}")
        if wrong:
            self.fail("counters (read, expected): " + ", ".join(
                f"{n} {g} {v}" for n, (g, v) in wrong.items())
                + f"; tallies {tally}")
        status = await self.read("STATUS")
        for name, key in (("late", "late"), ("overflow", "overflow"),
                          ("abort", "aborts")):
            bit = (status >> STATUS_BIT[name]) & 1
            if bit != int(tally[key] > 0):
                self.fail(f"STATUS.{name} {bit} with {tally[key]} events")
        if (status >> STATUS_BIT["backstop"]) & 1:
            self.fail("STATUS.backstop set: an engine hit its cycle "
                      "backstop")
        return got

    # ------------------------------------------------------------- stimulus

    def send(self, packets, start=None):
        """Queues packets; their `at` cycles are relative to `start`
        (default: a few cycles from now)."""
        base = self.cycle + 4 if start is None else start
        for packet in packets:
            packet.at = base + (packet.at or 0)
            self.syn.queue.append(packet)
        self.kick.set()

    def send_experiment(self, exp, xcfg, start=None, gap=0.0, period=None,
                        closing=True, label=None):
        period = period or scaled_rates(xcfg.d)[0]
        packets = packets_of(exp, period, gap=gap, closing=closing,
                             label=label or f"d{xcfg.d}")
        self.send(packets, start)
        return packets

    def pulse_reset(self, which, at, length):
        self.pins[which].append((at, at + length))
        self.kick.set()

    def in_reset_window(self, which, k, tail=2):
        """From the pin falling until `tail` cycles after it rises."""
        fall = self.last_fall[which]
        if fall is None:
            return False
        rise = self.last_rise[which]
        return k >= fall and (rise is None or rise < fall
                              or k <= rise + tail)

    def core_closed(self, k):
        """The core is closed while its fence is up, from FENCE_RISE cycles
        after its pin falls until the cycle before the fence drops. The
        reset at power-up is left out, because a controller's state is
        defined only once its pin has been low for a while."""
        fall, rise = self.last_fall["core"], self.last_rise["core"]
        if fall is None or fall < 0:
            return False
        if self.pin_level["core"] == 0:
            return k >= fall + FENCE_RISE
        return rise is not None and fall + FENCE_RISE <= k < rise + FENCE_DROP

    def apb_fenced(self, k):
        """The register file is in reset or in its fence after the pin
        rose, allowing for the synchronizer when the pin falls."""
        fall, rise = self.last_fall["apb"], self.last_rise["apb"]
        if fall is None or fall < 0:
            return False
        if self.pin_level["apb"] == 0:
            return k > fall + 3
        return rise is not None and rise > fall and k <= rise + RESET_FENCE

    # --------------------------------------------------------------- loop

    def _pin(self, which, k):
        for fall, rise in self.pins[which]:
            if fall <= k < rise:
                return 0
        return 1

    def _next_interest(self, k):
        cands = [self.syn.next_event(k), self.apb.next_event(k),
                 self.sink.next_event(k)]
        release = self.sb.next_release()
        if release is not None:
            cands.append(release - 1)
        for which in self.pins:
            for fall, rise in self.pins[which]:
                for edge in (fall, rise):
                    if edge > k:
                        cands.append(edge - 1)
        for cycle, _ in self.waiters:
            cands.append(cycle)
        cands = [c for c in cands if c is not None]
        return min(cands) if cands else k + 4096

    async def _main(self):
        dut = self.dut
        clk = dut.clk_i
        falling = FallingEdge(clk)
        read_only = ReadOnly()
        tvalid = dut.m_axis_cmt_tvalid
        strobe = dut.flip_strobe_o
        wake = (ValueChange(tvalid), ValueChange(strobe))
        kick = self.kick
        while True:
            await falling
            now = int(get_sim_time(unit="ps"))
            k = (now - self.t_start) // CLOCK_PS
            self.cycle = k
            self._drive(k)
            # inputs driven now stay during a skip, so they must be idle
            driving = self.syn.valid or self.apb.phase is not None
            await read_only
            quiet = self._sample(k) and not driving
            for entry in [w for w in self.waiters if w[0] <= k]:
                self.waiters.remove(entry)
                entry[1].set()
            if quiet:
                n = self._next_interest(k) - k
                if n > 2 and not kick.is_set():
                    await First(Timer((n - 1) * CLOCK_PS + CLOCK_PS // 4,
                                      unit="ps"), kick.wait(), *wake)
            kick.clear()

    def _drive(self, k):
        dut = self.dut
        for which, port in (("core", dut.rst_ni), ("apb", dut.presetn_i)):
            level = self._pin(which, k)
            if level != self.pin_level[which]:
                port.value = level
        self.syn.drive(k)
        self.sink.drive(k)
        self.apb.drive(k)

    def _sample(self, k):
        dut = self.dut
        for which in ("core", "apb"):
            level = self._pin(which, k)
            if level != self.pin_level[which]:
                self.pin_level[which] = level
                if level == 0:
                    self.last_fall[which] = k
                    self._reset_fall(which, k)
                else:
                    self.last_rise[which] = k
                    self._reset_rise(which, k)
        core_low = self.pin_level["core"] == 0
        apb_low = self.pin_level["apb"] == 0

        # syndrome stream
        tready = int(dut.s_axis_syn_tready.value)
        if tready and core_low and k > self.last_fall["core"] + RESET_GRACE:
            self.fail("s_axis_syn_tready high during a core reset")
        accepted = self.syn.sample(k, tready)
        if accepted is not None:
            self._accept(k, *accepted)

        # commit stream and strobe; outputs are free until the reset
        # controller has asserted the internal reset
        tvalid = int(dut.m_axis_cmt_tvalid.value)
        strobe = int(dut.flip_strobe_o.value)
        flip = int(dut.flip_o.value) if strobe else 0
        if self.core_closed(k) and (tready or tvalid or strobe):
            self.fail(f"(tready, tvalid, strobe) = ({tready}, {tvalid}, "
                      f"{strobe}) in cycle {k} with the core closed, its "
                      f"pin low from cycle {self.last_fall['core']}")
        core_deep = core_low and k > self.last_fall["core"] + RESET_GRACE
        if core_deep and (tvalid or strobe):
            self.fail("commit stream or strobe active during a core reset")
        if core_low and not core_deep:
            self.sink.cut()
            if strobe:
                self.sb.strobe(k, 0, 0)
        else:
            self.sb.strobe(k, strobe, flip)
            if tvalid or self.sink.pending is not None:
                self._commit(k, tvalid)
            elif self.sink.record is not None and \
                    not self.in_reset_window("core", k):
                self.fail(f"m_axis_cmt_tvalid low in cycle {k} inside the "
                          f"record presented in cycle "
                          f"{self.sink.record.present}, after "
                          f"{len(self.sink.record.beats)} beats")

        # APB
        pready = int(dut.pready_o.value)
        apb_deep = apb_low and k > self.last_fall["apb"] + RESET_GRACE
        if apb_deep and pready:
            self.fail("pready_o high during an APB reset")
        if self.apb.phase == "access":
            prdata = int(dut.prdata_o.value)
            pslverr = int(dut.pslverr_o.value)
            op = self.apb.sample(k, pready, prdata, pslverr)
            if op is not None and op.write and not op.err:
                self.regs.write(op.addr, op.data, op.strb, k)
            if op is None and not self.apb_may_wait(self.apb.op, k) and \
                    not self.in_reset_window("apb", k, RESET_GRACE):
                self.fail(f"pready_o low in an access phase "
                          f"(address 0x{self.apb.op.addr:03x})")
        return not (tvalid or strobe or self.sink.active()
                    or self.syn.valid or self.apb.phase)

    def apb_may_wait(self, op, k):
        """Whether the access phase of op may wait in cycle k outside an
        APB reset. Benches of registers with wait states override it."""
        return False

    def _reset_fall(self, which, k):
        self.log.info("%s reset pin low in cycle %d", which, k)
        if which == "core":
            self.stream.reset()
            self.sb.core_fall(k)
        else:
            self.regs.reset(k)

    def _reset_rise(self, which, k):
        self.log.info("%s reset pin high in cycle %d", which, k)
        if which == "core":
            self.sb.core_rise(k)
            self.sink.cut()

    def _accept(self, k, beat, last, marker, packet, index):
        if self.pin_level["core"] == 0:
            if k > self.last_fall["core"] + RESET_GRACE:
                self.fail("syndrome beat accepted during a core reset")
            return
        header = not self.stream.in_packet and marker
        if header and (beat & ROUND_MASK) == 0 and self.apb_fenced(k):
            self.fail("round-0 header admitted while the register file is "
                      "in reset or fenced")
        events = self.stream.beat(beat, last, k,
                                  lambda: self.regs.xcfg(k), packet.tag,
                                  marker=marker)
        for event in events:
            self.events.append(event)
            if event.kind != "epoch":
                self.log.info("stream %s in cycle %d: %s", event.kind, k,
                              event.detail)
            if event.kind == "epoch":
                self.sb.expect(event.close)

    def _commit(self, k, tvalid):
        dut = self.dut
        sink = self.sink
        resetting = self.in_reset_window("core", k)
        if not tvalid:
            if sink.pending is not None and not resetting:
                self.fail("m_axis_cmt_tvalid dropped before its beat "
                          "transferred")
            sink.pending = None
            return
        now = (int(dut.m_axis_cmt_tdata.value),
               int(dut.m_axis_cmt_tlast.value),
               int(dut.m_axis_cmt_tuser.value))
        beat, last, user = now
        if sink.pending is not None:
            if now != sink.pending and not resetting:
                self.fail(f"commit beat changed while waiting: was "
                          f"{sink.pending}, now {now}")
        elif user:
            if sink.record is not None and not resetting:
                self.fail(f"new record in cycle {k} cuts the record "
                          f"presented in cycle {sink.record.present} with no "
                          "core reset in between")
            sink.record = Observed(present=k)
            self.in_record_item = self.sb.present(k, beat)
        elif sink.record is None:
            self.fail(f"commit beat 0x{beat:016x} presented outside a record "
                      "(no tuser[0] start beat)")
        if not sink.tready:
            sink.pending = now
            return
        sink.pending = None
        record = sink.record
        if not record.beats:
            record.first_transfer = k
        record.beats.append(beat)
        if len(record.beats) > 64:
            self.fail("record longer than 64 beats without tlast")
        if last:
            record.end = k
            item = self.in_record_item
            sink.record = None
            self.in_record_item = None
            if item is not None:
                self.sb.complete(item, record)


# =============================================================================
# Common test steps
# =============================================================================

def base_seed(default):
    return int(os.environ.get("SBQ_SEED", str(default)))


async def new_bench(dut, name, salt, kind=Bench):
    """A started bench of type kind, seeded from SBQ_SEED and salt."""
    seed = base_seed(1) * 1000 + salt
    bench = await kind.create(dut, seed, name)
    bench.log.info("%s: seed %d, D_MAX %d, %d engines", name, seed,
                   bench.d_max, bench.engines)
    return bench


def clear_tally(bench):
    """Record tallies back to zero, the experiment count kept."""
    for key in bench.sb.tally:
        if key != "experiments":
            bench.sb.tally[key] = 0


async def clear_sticky(bench, irq_en=None):
    """STATUS and the counters cleared, the tallies with them, and IRQ_EN
    written unless irq_en is None."""
    await bench.write("STATUS", STATUS_ALL)
    await bench.write("CNT_CLEAR", COUNT_ALL)
    if irq_en is not None:
        await bench.write("IRQ_EN", irq_en)
    clear_tally(bench)


async def run_experiments(bench, items, gap=0.0, pause=0, drain=True):
    """Programs and sends experiments back to back. items are (xcfg, exp)
    pairs. The next configuration is written once the previous round 0 has
    been accepted whole, so no write meets a round 0; the next round 0
    follows the previous closing packet after one round period plus
    `pause` cycles."""
    previous = None
    start = bench.cycle + 8
    sent = []
    for xcfg, exp in items:
        if previous is not None:
            while len(previous[0].accepted) < len(previous[0].beats):
                await bench.run_cycles(16)
        await bench.configure(xcfg)
        start = max(start, bench.cycle + 4)
        period = scaled_rates(xcfg.d)[0]
        previous = bench.send_experiment(exp, xcfg, start=start, gap=gap,
                                         period=period)
        sent.append(previous)
        start = previous[-1].at + period + pause
    if drain:
        await bench.drain()
    return sent

