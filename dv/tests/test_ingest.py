# =============================================================================
# test_ingest.py : syndrome ingest model and tests
# =============================================================================

import os
import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from cocotb_tools.runner import get_results

import sbq_runner

# =============================================================================
# Constants of the specification
# =============================================================================

TAIL = 240
BUDGET_MIN = 128
SPACING_LEAD = 2
REL_ENTRIES = 8
ROUND_MASK = (1 << 15) - 1
CYCLE_MASK = (1 << 32) - 1
STAMP_MASK = (1 << 48) - 1

EVT_ROUND, EVT_CLOSING, EVT_ABORT = 0, 1, 2

STAT_BITS = {
    "drop": 7,
    "reject": 6,
    "abort_gap": 5,
    "abort_dup": 4,
    "abort_length": 3,
    "abort_restart": 2,
    "start": 1,
    "closing": 0,
}
ABORTS = ("abort_gap", "abort_dup", "abort_length", "abort_restart")


def ceil64(bits):
    return (bits + 63) // 64


def record_beats(d):
    dq = ceil64(d * d)
    s = ceil64((d * d - 1) // 2)
    return 2 + 2 * (1 + dq) + 2 * (1 + dq + 2 * s)


def release_gap(d):
    """Least distance of two release cycles at D_MAX d."""
    return max(record_beats(d), 8 * d + 28)


def round_payload_beats(d):
    return ceil64(d * d - 1)


def closing_payload_beats(d):
    return ceil64(d * d)


def scaled_config(d, init="X", readout="X", c=None, u=None):
    period = 40 * max(d + 1, 6)
    latency = 2 * d * period
    budget = d * period - 280
    return dict(d=d, c=c or d, u=u or d, ws=2, wt=2, L=latency, B=budget,
                init=init, ro=readout)


def config_valid(cfg, dmax, decode_flags=False):
    return (cfg["d"] % 2 == 1 and 3 <= cfg["d"] <= dmax
            and (not cfg.get("flags") or decode_flags)
            and 1 <= cfg["c"] <= dmax and 1 <= cfg["u"] <= dmax
            and cfg["ws"] >= 1 and cfg["wt"] >= 1 and cfg["B"] >= BUDGET_MIN
            and cfg["L"] >= 2 * cfg["B"] + TAIL)


def pack_xcfg(cfg):
    value = cfg["d"]
    for field, width in (("c", 5), ("u", 5), ("ws", 4), ("wt", 4), ("L", 20),
                         ("B", 16)):
        value = (value << width) | cfg[field]
    value = (value << 1) | (cfg["init"] == "Z")
    value = (value << 1) | (cfg["ro"] == "Z")
    # graph and weight bank are 0 in this bench, and flags leads them
    return value | (cfg.get("flags", 0) << 63)


# =============================================================================
# Code geometry, enumerated from the plaquette table
# =============================================================================

class Geometry:
    cache = {}

    @classmethod
    def of(cls, d):
        if d not in cls.cache:
            cls.cache[d] = cls(d)
        return cls.cache[d]

    def __init__(self, d):
        self.d = d
        self.ancillas = []
        for i in range(d + 1):
            for j in range(d + 1):
                basis = self.basis_at(i, j)
                if basis is not None:
                    self.ancillas.append((basis, i, j))
        assert len(self.ancillas) == d * d - 1
        for basis in "XZ":
            assert sum(1 for a in self.ancillas if a[0] == basis) == (d * d - 1) // 2

    def basis_at(self, i, j):
        d = self.d
        if (i + j) % 2 == 0:
            if i == 0:
                present = j % 2 == 0 and 2 <= j <= d - 1
            elif i == d:
                present = j % 2 == 1 and 1 <= j <= d - 2
            else:
                present = 1 <= j <= d - 1
            return "X" if present else None
        return "Z" if 1 <= i <= d - 1 else None

    def data_of(self, i, j):
        d = self.d
        return [(r, c) for r in (i - 1, i) for c in (j - 1, j)
                if 0 <= r < d and 0 <= c < d]


def bits_to_beats(bits):
    beats = []
    for start in range(0, len(bits), 64):
        word = 0
        for k, bit in enumerate(bits[start:start + 64]):
            word |= bit << k
        beats.append(word)
    return beats


def beats_to_bits(beats, count):
    return [(beats[k // 64] >> (k % 64)) & 1 for k in range(count)]


def header_word(index, end, stamp):
    return (index & ROUND_MASK) | (end << 15) | ((stamp & STAMP_MASK) << 16)


def beats_of(words):
    """(data, tlast, marker) of each beat of a packet. Beats written as
    (data, tlast) by a test carry no marker."""
    return [(w, k == len(words) - 1, int(k == 0)) for k, w in enumerate(words)]


def round_packet(index, stamp, ancilla_bits):
    return beats_of([header_word(index, 0, stamp)] + bits_to_beats(ancilla_bits))


def closing_packet(index, stamp, data_bits):
    return beats_of([header_word(index, 1, stamp)] + bits_to_beats(data_bits))


def unmarked(packet):
    return [(data, last, 0) for data, last, *_ in packet]


# =============================================================================
# Transaction-level model of ingest
# =============================================================================

class Model:
    """Processes accepted beats in order and predicts every output."""

    def __init__(self, dmax, decode_flags=False):
        self.dmax = dmax
        self.decode_flags = decode_flags
        self.ring = 7 * dmax
        self.gap = release_gap(dmax)
        self.exp_rounds = []
        self.exp_events = []
        self.exp_stats = {}
        self.closes = 0
        self.own = []
        self.base = 0
        self.reset()

    def reset(self):
        self.state = "hdr"
        self.stray = False
        self.active = False
        self.xcfg = None
        self.prev_round = 0
        self.next_round = 0
        self.count = 0
        self.pkt = None
        self.ref = {"X": {}, "Z": {}}
        self.good = (0, 0, 0)
        self.pending_event = False
        self.own = []
        self.closes_open = {}

    # ---- classification of an offered beat ---------------------------------

    def phase(self, count):
        period = self.xcfg["c"] + self.xcfg["u"]
        return count % period

    def classify(self, data, last, marker):
        """(is_header, fixes_close, round index) of the beat offered now. A
        beat without the marker at a header position has no index."""
        if self.state == "hdr":
            if not marker:
                return True, False, None
            index = data & ROUND_MASK
            fixes = self.active and (index == 0 or index != self.next_round or last)
            return True, fixes, index
        if self.state == "pay":
            error = bool(marker) or last != (len(self.pkt["beats"]) == self.pkt["n"] - 1)
            epoch_close = (not self.pkt["closing"] and
                           self.phase(self.pkt["count"]) == self.xcfg["c"] + self.xcfg["u"] - 1)
            fixes = self.active and (error or (last and (self.pkt["closing"] or epoch_close)))
            return False, fixes, None
        return False, False, None

    def own_check(self, cycle):
        """(overlap, full) of the own-release list for a T_close at cycle."""
        start = cycle + self.xcfg["L"]
        overlap = any(abs(start - other) < self.gap for _, other in self.own)
        live = sum(1 for inserted, other in self.own if inserted < cycle and other >= cycle)
        return overlap, live >= REL_ENTRIES

    # ---- accepted beats -------------------------------------------------------

    def stat(self, cycle, name):
        self.exp_stats[cycle + 1] = self.exp_stats.get(cycle + 1, 0) | (1 << STAT_BITS[name])

    def abort(self, cycle, name):
        self.stat(cycle, name)
        round_index, slot, stamp = self.good
        self.exp_events.append(dict(kind=EVT_ABORT, first=0, round=round_index, slot=slot,
                                    cycle=(self.base + cycle) & CYCLE_MASK, stamp=stamp,
                                    cx=0, cz=0,
                                    xcfg=pack_xcfg(self.xcfg)))
        self.active = False
        self.pending_event = True

    def accept(self, cycle, data, last, marker, xcfg_in):
        is_header, fixes, _ = self.classify(data, last, marker)
        if fixes:
            self.own = [(k, s) for k, s in self.own if s >= cycle]
            self.own.append((cycle, cycle + self.xcfg["L"]))
            self.closes_open[(self.base + cycle) & CYCLE_MASK] = cycle + self.xcfg["L"]
        if is_header and not marker:
            # a run of unmarked beats is one dropped packet
            if not self.stray:
                self.stat(cycle, "drop")
            self.stray = not last
        elif is_header:
            self.stray = False
            self.accept_header(cycle, data, last, xcfg_in)
        elif self.state == "pay":
            self.accept_payload(cycle, data, last, marker)
        elif last:
            self.state = "hdr"

    def accept_header(self, cycle, data, last, xcfg_in):
        index = data & ROUND_MASK
        end = (data >> 15) & 1
        stamp = data >> 16
        was_active = self.active
        payload = None
        if was_active:
            if index == 0:
                self.abort(cycle, "abort_restart")
            elif index != self.next_round:
                self.abort(cycle, "abort_dup" if index == self.prev_round else "abort_gap")
            elif last:
                self.abort(cycle, "abort_length")
            else:
                n = closing_payload_beats(self.xcfg["d"]) if end else \
                    round_payload_beats(self.xcfg["d"])
                payload = dict(first=False, closing=bool(end), count=self.count + 1)
                payload["n"] = n
        if index == 0:
            self.xcfg = dict(xcfg_in)
            if end:
                self.stat(cycle, "drop")
            elif not config_valid(xcfg_in, self.dmax, self.decode_flags):
                self.stat(cycle, "reject")
            elif last:
                self.stat(cycle, "drop")
            else:
                payload = dict(first=True, closing=False, count=0,
                               n=round_payload_beats(xcfg_in["d"]))
        elif not was_active:
            self.stat(cycle, "drop")
        if payload is not None:
            payload.update(index=index, stamp=stamp, beats=[])
            self.pkt = payload
            self.state = "pay"
        else:
            self.state = "hdr" if last else "drop"

    def accept_payload(self, cycle, data, last, marker):
        pkt = self.pkt
        expected_last = len(pkt["beats"]) == pkt["n"] - 1
        pkt["beats"].append(data)
        if last and expected_last and not marker:
            self.state = "hdr"
            if pkt["first"]:
                self.stat(cycle, "start")
                self.active = True
            if pkt["closing"]:
                self.stat(cycle, "closing")
                self.active = False
            self.unpack(cycle, pkt)
            return
        if marker or last != expected_last:
            if pkt["first"]:
                self.stat(cycle, "drop")
            else:
                self.abort(cycle, "abort_length")
            self.state = "hdr" if last else "drop"

    # ---- detection events -----------------------------------------------------

    def unpack(self, cycle, pkt):
        cfg = self.xcfg
        d = cfg["d"]
        geom = Geometry.of(d)
        defects = {"X": [], "Z": []}
        if pkt["closing"]:
            bits = beats_to_bits(pkt["beats"], d * d)
            basis = cfg["ro"]
            for b, i, j in geom.ancillas:
                if b != basis:
                    continue
                value = 0
                for r, c in geom.data_of(i, j):
                    value ^= bits[r * d + c]
                if value ^ self.ref[b][(i, j >> 1)]:
                    defects[b].append((i, j >> 1))
            covers = (1, 0) if basis == "X" else (0, 1)
            kind = EVT_CLOSING
        else:
            bits = beats_to_bits(pkt["beats"], d * d - 1)
            syndrome = {"X": {}, "Z": {}}
            for k, (b, i, j) in enumerate(geom.ancillas):
                syndrome[b][(i, j >> 1)] = bits[k]
            for b in "XZ":
                for p in sorted(syndrome[b]):
                    if pkt["first"]:
                        defect = syndrome[b][p] if b == cfg["init"] else 0
                    else:
                        defect = syndrome[b][p] ^ self.ref[b][p]
                    if defect:
                        defects[b].append(p)
            self.ref = syndrome
            cover = 1 if self.phase(pkt["count"]) < cfg["c"] else 3
            covers = (cover, cover)
            kind = EVT_ROUND
            self.count = pkt["count"]
            self.prev_round = pkt["index"]
            self.next_round = 1 if pkt["index"] == ROUND_MASK else pkt["index"] + 1
        for b in "XZ":
            defects[b].sort()
        slot = self.closes % self.ring
        self.closes += 1
        self.exp_rounds.append(dict(X=defects["X"], Z=defects["Z"], covers=covers,
                                    tlast=cycle, d=d))
        self.exp_events.append(dict(kind=kind, first=int(pkt["first"]), round=pkt["index"],
                                    slot=slot, cycle=(self.base + cycle) & CYCLE_MASK,
                                    stamp=pkt["stamp"],
                                    cx=len(defects["X"]), cz=len(defects["Z"]),
                                    xcfg=pack_xcfg(cfg)))
        if kind == EVT_ROUND:
            self.good = (pkt["index"], slot, pkt["stamp"])
        self.pending_event = True


# =============================================================================
# Environment: one coroutine drives, samples and checks every cycle
# =============================================================================

def level(setting):
    if isinstance(setting, bool):
        return setting
    return random.random() < setting


class Env:

    def __init__(self, dut, seed, cycle_base=None):
        self.dut = dut
        self.dmax = int(os.environ.get("SBQ_DMAX", "11"))
        self.rng = random.Random(seed)
        random.seed(seed)
        self.model = Model(self.dmax)
        self.cycle = 0
        self.base = self.rng.getrandbits(32) if cycle_base is None else cycle_base
        self.model.base = self.base
        self.run_seen = False
        self.holding_next = 0
        self.header_held = False
        self.queue = deque()
        self.offer = None
        self.gap = 0.0
        self.cfg = scaled_config(min(11, self.dmax))
        self.fence = False
        self.engines_ready = True
        self.rb_free = True
        self.win_free = True
        self.spacing_ok = True
        # release table: one entry per reserved epoch, freed when its record
        # has left, which the sink can hold off
        self.sink_ready = True
        self.free_at = set()
        self.free_plan = {}
        self.closes_seen = 0
        self.table = []
        self.reserve_at = []
        self.reservations = []
        self.freed = 0
        self.credit = REL_ENTRIES
        self.rst = False
        self.scrubbed = False
        self.ready_seen = False
        self.written = {}
        self.in_reset = False
        self.last_reset = 0
        self.act_round = None
        self.act_rounds = 0
        self.act_events = 0
        self.act_closes = 0
        self.last_close = -1
        self.round_events = 0
        self.accepted = []
        self.held = []
        self.stats_seen = []
        self.errors = []
        self.running = True
        self.idle_cycles = 0

    # ---- helpers used by the tests --------------------------------------------

    def send(self, packet):
        self.queue.extend((beat + (0,))[:3] for beat in packet)

    async def cycles(self, n):
        for _ in range(n):
            await FallingEdge(self.dut.clk_i)

    async def drain(self, extra=40, limit=200000):
        # a mismatch already seen ends the test at once, not at the limit
        for _ in range(limit):
            await FallingEdge(self.dut.clk_i)
            if self.errors:
                break
            if not self.queue and self.offer is None and not self.model.pending_event:
                break
        assert not self.errors, "\n".join(self.errors[:20])
        await self.cycles(extra)
        assert not self.queue and self.offer is None, "stream did not drain"

    async def reset(self, cycles=8):
        self.rst = True
        await self.cycles(cycles)
        self.rst = False

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        if len(self.errors) < 20:
            self.dut._log.error(f"cycle {self.cycle}: {text}")

    def check(self):
        m = self.model
        if self.act_events != len(m.exp_events):
            self.fail(f"{self.act_events} events seen, {len(m.exp_events)} expected")
        if self.act_rounds != len(m.exp_rounds):
            self.fail(f"{self.act_rounds} rounds seen, {len(m.exp_rounds)} expected")
        assert not self.errors, "\n".join(self.errors[:20])

    def stats(self, name):
        return [c for c, bits in self.stats_seen if bits >> STAT_BITS[name] & 1]

    # ---- the cycle loop -------------------------------------------------------

    def write(self, name, value):
        if self.written.get(name) != value:
            self.written[name] = value
            getattr(self.dut, name).value = value

    def drive(self):
        if self.offer is None and self.queue and self.rng.random() >= self.gap:
            self.offer = self.queue.popleft()
        self.write("rst_ni", 0 if self.rst else 1)
        if self.offer is not None:
            self.write("s_axis_tvalid_i", 1)
            self.write("s_axis_tdata_i", self.offer[0])
            self.write("s_axis_tlast_i", int(self.offer[1]))
            self.write("s_axis_tuser_i", int(self.offer[2]))
        else:
            self.write("s_axis_tvalid_i", 0)
            if self.rng.random() < 0.1:
                self.write("s_axis_tdata_i", self.rng.getrandbits(64))
                self.write("s_axis_tlast_i", self.rng.getrandbits(1))
                self.write("s_axis_tuser_i", self.rng.getrandbits(1))
        self.write("cycle_load_i", int(self.cycle == 1))
        self.write("cycle_base_i", (self.base + 2) & CYCLE_MASK)
        cfg = self.cfg
        self.write("cfg_d_i", cfg["d"])
        self.write("cfg_c_i", cfg["c"])
        self.write("cfg_u_i", cfg["u"])
        self.write("cfg_w_space_i", cfg["ws"])
        self.write("cfg_w_time_i", cfg["wt"])
        self.write("cfg_latency_i", cfg["L"])
        self.write("cfg_budget_i", cfg["B"])
        self.write("cfg_init_basis_i", int(cfg["init"] == "Z"))
        self.write("cfg_readout_basis_i", int(cfg["ro"] == "Z"))
        self.write("cfg_flags_i", cfg.get("flags", 0))
        self.freed = 0
        if self.table and not self.rst:
            self.table.sort()
            forced = self.cycle in self.free_at
            if forced or (self.table[0] <= self.cycle and level(self.sink_ready)):
                self.table.pop(0)
                self.freed = 1
        now = dict(fence=level(self.fence), ready=level(self.engines_ready),
                   rb=level(self.rb_free), win=level(self.win_free),
                   spacing=level(self.spacing_ok))
        self.now = now
        self.write("ctrl_i", now["fence"] | now["ready"] << 1 | now["rb"] << 2 |
                   now["win"] << 3 | self.freed << 4 | now["spacing"] << 5)
        self.write("rb_slot_i", self.act_closes % self.model.ring)

    async def run(self):
        dut = self.dut
        while self.running:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def sample(self):
        dut = self.dut
        m = self.model
        c = self.cycle
        now = self.now
        if self.rst:
            if not self.in_reset:
                self.on_reset()
            self.in_reset = True
            self.scrubbed = False
            self.run_seen = False
            self.holding_next = 0
            self.header_held = False
            self.last_reset = c
            self.table.clear()
            self.reserve_at.clear()
            self.credit = REL_ENTRIES
            self.closes_seen = 0
            self.free_at.clear()
            return
        self.in_reset = False
        flags = int(dut.flags_o.value)
        tready = flags >> 12 & 1
        holding = flags >> 11 & 1
        tvalid = self.offer is not None

        # admission rules
        is_header = False
        if tvalid:
            data, last, marker = self.offer
            is_header, fixes, index = m.classify(data, last, marker)
            reasons = []
            if not self.scrubbed:
                reasons.append("scrub")
            if is_header:
                if m.pending_event:
                    reasons.append("unpack")
                for key in ("rb", "win"):
                    if not now[key]:
                        reasons.append(key)
                if index == 0 and now["fence"]:
                    reasons.append("fence")
                # a negative spacing answer, no credit or the fence holds a
                # header for its first cycle, because it is judged from a
                # registered copy
                overlap, full = m.own_check(c) if m.own else (False, False)
                spacing = now["spacing"] and not overlap and not full and self.credit
                if (not spacing or now["fence"]) and not self.header_held:
                    reasons.append("first")
            if fixes:
                overlap, full = m.own_check(c)
                if not now["spacing"]:
                    reasons.append("spacing")
                if not self.credit:
                    reasons.append("credit")
                if overlap:
                    reasons.append("own")
                if full:
                    reasons.append("own_full")
            if tready != int(not reasons):
                self.fail(f"tready {tready} with reasons {reasons}, beat {data:#x} last {last}")
            if not tready:
                self.held.append((c, tuple(reasons)))
        # holding_o is registered and shows the beat of the previous cycle
        if holding != self.holding_next:
            self.fail("holding_o does not match the beat held a cycle earlier")
        self.holding_next = int(tvalid and self.run_seen and not tready)
        self.header_held = tvalid and is_header and not tready
        if now["ready"]:
            self.ready_seen = True

        # outputs of this cycle
        if (flags >> 10 & 1) != int(m.active):
            self.fail(f"active_o {flags >> 10 & 1}, model {m.active}")
        stat = flags & 0xFF
        expected_stat = m.exp_stats.pop(c, 0)
        if stat != expected_stat:
            self.fail(f"stat {stat:08b}, expected {expected_stat:08b}")
        if stat:
            self.stats_seen.append((c, stat))
        if flags >> 9 & 1:
            self.on_entry(c)
        if flags >> 8 & 1:
            self.on_event(c)

        # acceptance
        if tvalid and tready:
            data, last, marker = self.offer
            _, fixes, _ = m.classify(data, last, marker)
            if fixes:
                self.check_query(c)
            self.accepted.append((c, data, last, fixes))
            m.accept(c, data, last, marker, self.cfg)
            self.offer = None
            self.credit -= int(fixes)
            # a planned free, a number of cycles after the n-th closing beat
            self.closes_seen += int(fixes)
            if fixes and self.closes_seen in self.free_plan:
                self.free_at.add(c + self.free_plan[self.closes_seen])
        self.credit += self.freed
        self.reserve(c)
        self.run_seen = True
        if self.ready_seen:
            self.scrubbed = True

    def check_query(self, c):
        query = int(self.dut.query_o.value)
        expected = (self.base + c + self.model.xcfg["L"]) & CYCLE_MASK
        if c - self.last_reset < 3 or query != (1 << 32 | expected):
            self.fail(f"spacing query {query:#x}, expected time {expected:#x}")

    def reserve(self, c):
        """Reservations of the scheduler, each into a free release entry."""
        for at, due in [r for r in self.reserve_at if r[0] == c]:
            self.reserve_at.remove((at, due))
            if len(self.table) >= REL_ENTRIES:
                self.fail("reservation with every release entry in use")
            self.table.append(due + 4)
            self.reservations.append(c)

    def on_entry(self, c):
        dut = self.dut
        if self.act_round is None:
            self.act_round = dict(X=[], Z=[], first=c)
        if int(dut.rb_wr_close_o.value):
            covers = (int(dut.rb_wr_covers_x_o.value), int(dut.rb_wr_covers_z_o.value))
            self.act_round["covers"] = covers
            self.compare_round(c, self.act_round)
            self.last_close = c
            self.act_rounds += 1
            self.act_closes += 1
            self.act_round = None
        else:
            basis = "Z" if int(dut.rb_wr_basis_o.value) else "X"
            self.act_round[basis].append((int(dut.rb_wr_i_o.value),
                                          int(dut.rb_wr_jh_o.value)))

    def compare_round(self, c, actual):
        m = self.model
        k = self.act_rounds
        if k >= len(m.exp_rounds):
            self.fail(f"unexpected round close {actual}")
            return
        expected = m.exp_rounds[k]
        for key in ("X", "Z", "covers"):
            if actual[key] != expected[key]:
                self.fail(f"round {k} {key}: got {actual[key]}, expected {expected[key]}")
        d = expected["d"]
        bound = (d + 1) + len(expected["X"]) + len(expected["Z"]) + 6
        if c - expected["tlast"] > bound:
            self.fail(f"round {k} unpack took {c - expected['tlast']} cycles")

    def on_event(self, c):
        dut = self.dut
        m = self.model
        actual = dict(kind=int(dut.evt_kind_o.value), first=int(dut.evt_first_o.value),
                      round=int(dut.evt_round_o.value), slot=int(dut.evt_slot_o.value),
                      cycle=int(dut.evt_cycle_o.value), stamp=int(dut.evt_stamp_o.value),
                      cx=int(dut.evt_count_x_o.value), cz=int(dut.evt_count_z_o.value),
                      xcfg=int(dut.evt_xcfg_o.value))
        k = self.act_events
        self.act_events += 1
        m.pending_event = False
        # the scheduler registers the event and reserves in the next cycle
        if actual["cycle"] in m.closes_open:
            self.reserve_at.append((c + 1, m.closes_open.pop(actual["cycle"])))
        if k >= len(m.exp_events):
            self.fail(f"unexpected event {actual}")
            return
        expected = m.exp_events[k]
        if actual["kind"] != EVT_ABORT:
            self.round_events += 1
            if self.round_events > self.act_rounds or self.last_close >= c:
                self.fail(f"event {k} before its close entry")
        if actual != expected:
            self.fail(f"event {k}: got {actual}, expected {expected}")

    def on_reset(self):
        """A core reset drops the round in flight on both sides."""
        m = self.model
        del m.exp_events[self.act_events:]
        del m.exp_rounds[self.act_rounds:]
        m.exp_stats.clear()
        m.closes = self.act_closes
        self.round_events = self.act_rounds
        m.reset()
        self.act_round = None
        self.ready_seen = False
        self.offer = None


async def start(dut, seed, cycle_base=None, scrub_wait=0):
    env = Env(dut, seed, cycle_base)
    dut.rst_ni.value = 0
    dut.s_axis_tvalid_i.value = 0
    dut.clk_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    env.rst = True
    env.engines_ready = scrub_wait == 0
    cocotb.start_soon(env.run())
    await env.cycles(6)
    env.rst = False
    if scrub_wait:
        await env.cycles(scrub_wait)
        env.engines_ready = True
    return env


# =============================================================================
# Stimulus
# =============================================================================

class Experiment:
    """Round packets of one experiment, with continuous indices."""

    def __init__(self, env, cfg, density=0.1, first_index=0):
        self.env = env
        self.cfg = cfg
        self.d = cfg["d"]
        self.density = density
        self.index = first_index
        self.geom = Geometry.of(self.d)

    def bits(self, count):
        rng = self.env.rng
        return [int(rng.random() < self.density) for _ in range(count)]

    def stamp(self):
        return self.env.rng.getrandbits(48)

    def advance(self):
        self.index = 1 if self.index == ROUND_MASK else self.index + 1

    def round(self, bits=None):
        packet = round_packet(self.index, self.stamp(),
                              bits if bits is not None else self.bits(self.d * self.d - 1))
        self.advance()
        return packet

    def closing(self, bits=None):
        return closing_packet(self.index, self.stamp(),
                              bits if bits is not None else self.bits(self.d * self.d))


async def run_experiment(env, cfg, rounds, density=0.1, closing=True):
    env.cfg = cfg
    exp = Experiment(env, cfg, density)
    for _ in range(rounds):
        env.send(exp.round())
    if closing:
        env.send(exp.closing())
    return exp


# =============================================================================
# Tests
# =============================================================================

def dmax():
    return int(os.environ.get("SBQ_DMAX", "11"))


def distances():
    return [d for d in (3, 5, 7, 11, 17) if d <= dmax()]


@cocotb.test()
async def test_rounds_random(dut):
    """Random rounds at every distance of the build, bit-exact against the model."""
    env = await start(dut, 11)
    for d in distances():
        for trial in range(2):
            init = env.rng.choice("XZ")
            readout = env.rng.choice("XZ")
            cfg = scaled_config(d, init, readout, c=env.rng.randint(1, d),
                                u=env.rng.randint(1, d))
            env.gap = env.rng.choice([0.0, 0.3])
            env.rb_free = env.win_free = env.sink_ready = 0.9 if trial else True
            env.spacing_ok = 0.7 if trial else True
            density = env.rng.choice([0.02, 0.1, 0.5])
            await run_experiment(env, cfg, env.rng.randint(2 * d, 5 * d), density)
            await env.drain()
    env.check()
    assert len(env.stats("closing")) == 2 * len(distances())


@cocotb.test()
async def test_round0_bases(dut):
    """Round 0 compares the initialized basis against zero only."""
    env = await start(dut, 12)
    d = min(5, dmax())
    for init in "XZ":
        cfg = scaled_config(d, init=init)
        env.cfg = cfg
        exp = Experiment(env, cfg)
        env.send(exp.round([1] * (d * d - 1)))
        env.send(exp.round([1] * (d * d - 1)))
        env.send(exp.round([0] * (d * d - 1)))
        env.send(exp.closing([0] * (d * d)))
        await env.drain()
    env.check()
    s = (d * d - 1) // 2
    rounds = env.model.exp_rounds
    for k, init in enumerate("XZ"):
        first, second, third = rounds[4 * k:4 * k + 3]
        assert len(first[init]) == s and not first["Z" if init == "X" else "X"]
        assert not second["X"] and not second["Z"]
        assert len(third["X"]) == s and len(third["Z"]) == s


@cocotb.test()
async def test_closing_readout(dut):
    """The closing packet adds a layer to the readout basis only."""
    env = await start(dut, 13)
    d = min(7, dmax())
    for readout in "XZ":
        cfg = scaled_config(d, readout=readout)
        env.cfg = cfg
        exp = Experiment(env, cfg, density=0.3)
        env.send(exp.round())
        env.send(exp.round([0] * (d * d - 1)))
        env.send(exp.closing())
        await env.drain()
        last = env.model.exp_rounds[-1]
        other = "Z" if readout == "X" else "X"
        assert last["covers"] == ((1, 0) if readout == "X" else (0, 1))
        assert not last[other]
        assert env.model.exp_events[-1]["kind"] == EVT_CLOSING
    # a single flipped data qubit in the middle marks its plaquettes
    cfg = scaled_config(d, readout="Z")
    env.cfg = cfg
    exp = Experiment(env, cfg)
    env.send(exp.round([0] * (d * d - 1)))
    bits = [0] * (d * d)
    bits[(d // 2) * d + d // 2] = 1
    env.send(exp.closing(bits))
    await env.drain()
    assert len(env.model.exp_rounds[-1]["Z"]) == 2
    env.check()
    assert len(env.stats("closing")) == 3


@cocotb.test()
async def test_header_errors(dut):
    """Every stream error and its outcome."""
    env = await start(dut, 14)
    d = min(11, dmax())
    cfg = scaled_config(d)
    env.cfg = cfg
    m = env.model

    def exp_with(indices):
        exp = Experiment(env, cfg)
        packets = []
        for index in indices:
            exp.index = index
            packets.append(exp.round())
        return exp, packets

    async def case(packets, name, count=1):
        before = len(env.stats(name))
        for packet in packets:
            env.send(packet)
        await env.drain()
        assert len(env.stats(name)) - before == count, name

    # gap, duplicate, then packets dropped until round 0
    _, packets = exp_with([0, 1, 2, 4, 5, 6])
    await case(packets, "abort_gap")
    assert len(env.stats("drop")) == 2
    _, packets = exp_with([0, 1, 1, 2])
    await case(packets, "abort_dup")
    # restart: the old experiment aborts, the new one starts
    _, packets = exp_with([0, 1, 2, 0, 1, 2])
    await case(packets, "abort_restart")
    assert m.active
    kinds = [e["kind"] for e in m.exp_events[-5:]]
    assert kinds == [EVT_ROUND, EVT_ABORT, EVT_ROUND, EVT_ROUND, EVT_ROUND]
    # restart with a bad length: abort, drop, no experiment
    exp, packets = exp_with([3, 0])
    packets[1] = packets[1][:-1] + [(packets[1][-1][0], False), (0, True)]
    await case(packets, "abort_restart")
    assert not m.active
    # a closing packet with the wrong index
    exp, packets = exp_with([0, 1, 2])
    exp.index = 5
    packets.append(exp.closing())
    await case(packets, "abort_gap")
    # header-only packet during an experiment
    exp, packets = exp_with([0, 1])
    packets.append([(header_word(2, 0, 7), True, 1)])
    await case(packets, "abort_length")
    # early tlast and missing tlast
    for mode in ("early", "missing"):
        exp, packets = exp_with([0, 1, 2])
        bad = packets[2]
        if mode == "early":
            bad = bad[:-1]
            bad[-1] = (bad[-1][0], True)
        else:
            bad = bad[:-1] + [(bad[-1][0], False), (1, False), (2, True)]
        packets[2] = bad
        packets.append(exp.round())
        await case(packets, "abort_length")
        assert not m.active
    # not round 0 and no experiment
    exp, packets = exp_with([9])
    await case(packets, "drop")
    # round 0 with the end flag, and a round 0 of the wrong length
    await case([closing_packet(0, 1, [0] * (d * d))], "drop")
    exp, packets = exp_with([0])
    longer = packets[0][:-1] + [(packets[0][-1][0], False), (0, True)]
    await case([longer], "drop")
    assert not m.active
    # invalid configurations at round 0, then valid corner values
    base = scaled_config(d)
    invalid = [dict(d=d - 1), dict(d=1), dict(d=dmax() + 2), dict(c=0), dict(c=dmax() + 1),
               dict(u=0), dict(u=dmax() + 1), dict(ws=0), dict(wt=0),
               dict(B=BUDGET_MIN - 1, L=1000),
               dict(B=300, L=2 * 300 + TAIL - 1)]
    for change in invalid:
        env.cfg = dict(base, **change)
        exp = Experiment(env, base)
        await case([exp.round(), exp.round()], "reject")
        assert len(env.stats("drop")) > 0 and not m.active
    for change in (dict(B=BUDGET_MIN, L=2 * BUDGET_MIN + TAIL), dict(c=dmax(), u=1), dict(ws=15, wt=1)):
        env.cfg = dict(base, **change)
        exp = Experiment(env, base)
        await case([exp.round(), exp.round(), exp.closing()], "start")
    env.check()
    assert len(env.stats("start")) >= 9


@cocotb.test()
async def test_header_marker(dut):
    """Beats without the header marker where a header is expected are
    dropped as one packet per run, and a marked beat inside a packet is a
    length error."""
    env = await start(dut, 20)
    await env.cycles(10)
    d = min(11, dmax())
    cfg = scaled_config(d)
    env.cfg = cfg
    m = env.model

    async def drops_of(packets):
        before = len(env.stats("drop"))
        for packet in packets:
            env.send(packet)
        await env.drain()
        return len(env.stats("drop")) - before

    # outside an experiment: a run ends with its tlast or at a marked beat
    stray = unmarked(Experiment(env, cfg).round())
    assert await drops_of([stray]) == 1
    assert await drops_of([stray, stray]) == 2
    late = Experiment(env, cfg, first_index=5)
    assert await drops_of([stray[:1], stray[:1], late.round(), stray]) == 3
    assert not m.active

    # inside an experiment: no abort, and the next marked round continues it
    exp = Experiment(env, cfg)
    env.send(exp.round())
    env.send(exp.round())
    other = Experiment(env, cfg, first_index=exp.index)
    assert await drops_of([unmarked(other.round()), exp.round()]) == 1
    assert await drops_of([unmarked(other.round())[:1] * 3, exp.round()]) == 1
    assert await drops_of([unmarked(other.round())[1:], exp.round()]) == 1
    assert m.active and not [n for n in ABORTS if env.stats(n)]

    # unmarked beats right after an epoch-closing tlast, with the spacing
    # answer negative: they wait at most their first cycle
    while exp.index % (cfg["c"] + cfg["u"]) != 0:
        env.send(exp.round())
    await env.drain(extra=0)
    env.spacing_ok = 0.3
    for _ in range(4):
        env.send(unmarked(other.round())[:2])
    env.send(exp.round())
    await env.drain()
    env.spacing_ok = True
    assert m.active and not [n for n in ABORTS if env.stats(n)]

    # a marked payload beat: abort in an experiment, with or without tlast
    beats = 1 + round_payload_beats(d)
    for cut in (1, beats - 1):
        packet = exp.round()
        bad = packet[:cut] + [(packet[cut][0], packet[cut][1], 1)] + packet[cut + 1:]
        before = len(env.stats("abort_length"))
        env.send(bad)
        env.send(exp.round())
        await env.drain()
        assert len(env.stats("abort_length")) == before + 1
        assert not m.active
        exp = Experiment(env, cfg)
        env.send(exp.round())
        env.send(exp.round())
        await env.drain()
        assert m.active

    # a marked beat inside round 0 is a drop, and inside a dropped packet it
    # only continues the drop
    first = Experiment(env, cfg)
    packet = first.round()
    assert await drops_of([packet[:1] + [(0, False, 1), (0, True, 0)]]) == 1
    assert not m.active
    ignored = Experiment(env, cfg, first_index=5).round()
    assert await drops_of([ignored[:1] + [(0, False, 1)] + ignored[1:]]) == 1
    await run_experiment(env, cfg, 2)
    await env.drain()
    env.check()
    assert not m.active and len(env.stats("start")) == 4


@cocotb.test()
async def test_flags_reject(dut):
    """A round 0 with FLAGS set is an invalid configuration while the build
    does not decode flags, and FLAGS is latched at round 0 with the rest."""
    env = await start(dut, 21)
    d = min(11, dmax())
    cfg = scaled_config(d)
    m = env.model
    flagged = dict(cfg, flags=1)

    # rejected at its header, whatever its length, and no experiment
    env.cfg = flagged
    exp = Experiment(env, cfg)
    before = len(env.stats("reject"))
    env.send(exp.round())
    env.send(exp.round())
    env.send([(header_word(0, 0, 3), True, 1)])
    await env.drain()
    assert len(env.stats("reject")) == before + 2 and not m.active
    assert not env.stats("start")

    # a round 0 with the end flag is a drop, not a reject
    exp = Experiment(env, cfg)
    before = len(env.stats("drop"))
    env.send(exp.closing())
    await env.drain()
    assert len(env.stats("drop")) == before + 1

    # FLAGS set in the shadow after round 0 changes nothing of the running
    # experiment, and the next round 0 is rejected and aborts it
    env.cfg = cfg
    exp = Experiment(env, cfg)
    env.send(exp.round())
    await env.drain()
    env.cfg = flagged
    for _ in range(3):
        env.send(exp.round())
    await env.drain()
    assert m.active and m.exp_events[-1]["xcfg"] == pack_xcfg(cfg)
    before = len(env.stats("reject"))
    env.send(Experiment(env, cfg).round())
    await env.drain()
    assert len(env.stats("reject")) == before + 1
    assert len(env.stats("abort_restart")) == 1 and not m.active
    env.cfg = cfg
    await run_experiment(env, cfg, 2)
    await env.drain()
    env.check()
    assert len(env.stats("start")) == 2


@cocotb.test()
async def test_admission_holds(dut):
    """Each admission hold keeps tready low at its beat and only there."""
    env = await start(dut, 15, scrub_wait=40)
    first = env.accepted[0][0] if env.accepted else None
    assert first is None
    d = min(3, dmax())
    cfg = scaled_config(d, c=2, u=1)
    cfg["B"] = BUDGET_MIN
    cfg["L"] = 960
    env.cfg = cfg

    # scrub after reset: round 0 offered at once, accepted only after ready
    exp = Experiment(env, cfg)
    env.send(exp.round())
    await env.drain()
    assert env.accepted[0][0] > 40

    async def hold(attr, cycles=30):
        setattr(env, attr, False)
        env.send(exp.round())
        await env.cycles(cycles)
        assert env.offer is not None and env.offer[0] & ROUND_MASK == exp.index - 1, attr
        setattr(env, attr, True)
        await env.drain()

    for attr, key in (("rb_free", "rb"), ("win_free", "win")):
        await hold(attr)
        assert any(key in r for _, r in env.held), attr

    # payload beats are never held by the resources
    env.rb_free = env.win_free = False
    packet = exp.round()
    env.send(packet[:1])
    env.rb_free = env.win_free = True
    await env.cycles(2)
    env.rb_free = env.win_free = False
    env.send(packet[1:])
    await env.cycles(4)
    assert env.offer is None
    env.rb_free = env.win_free = True

    # release spacing at an epoch-closing tlast (P = 3, so every third round)
    env.spacing_ok = False
    for _ in range(3):
        env.send(exp.round())
    await env.cycles(60)
    assert env.offer is not None and env.offer[1]
    env.spacing_ok = True
    await env.drain()
    assert any("spacing" in r for _, r in env.held)

    # a header that fixes no release cycle waits exactly one cycle on a
    # negative spacing answer
    env.spacing_ok = False
    for _ in range(3):
        mark = len(env.held)
        env.send(exp.round())
        await env.cycles(20)
        if env.offer is None:
            break
        env.spacing_ok = True
        await env.drain()
        env.spacing_ok = False
    env.spacing_ok = True
    await env.drain()
    held = [r for _, r in env.held[mark:]]
    assert held == [("first",)], held

    # own releases: an abort header right after an epoch close waits REL_GAP
    while exp.index % 3 != 2:
        env.send(exp.round())
    await env.drain()
    done = len(env.accepted)
    env.send(exp.round([0] * (d * d - 1)))
    exp.index += 3
    env.send(exp.round())
    await env.drain()
    close_cycle = env.accepted[done + 1][0]
    assert env.accepted[done + 1][3]
    abort_cycle = env.accepted[done + 2][0]
    assert abort_cycle - close_cycle >= release_gap(dmax()), (close_cycle, abort_cycle)
    assert any("own" in r for _, r in env.held)

    # apb fence: only a round-0 header waits
    exp = Experiment(env, cfg)
    env.fence = True
    env.send(exp.round())
    await env.cycles(20)
    assert env.offer is not None
    env.fence = False
    await env.drain()
    env.fence = True
    env.send(exp.round())
    env.send(exp.closing())
    await env.drain()
    env.fence = False
    assert any("fence" in r for _, r in env.held)
    env.check()


@cocotb.test()
async def test_release_room(dut):
    """Closing beats wait for a release entry as the last free one is reserved."""
    env = await start(dut, 19)
    d = 3
    cfg = scaled_config(d, c=1, u=1)
    cfg["B"] = BUDGET_MIN
    cfg["L"] = 2 * BUDGET_MIN + TAIL
    env.cfg = cfg
    env.sink_ready = False
    # eight closes span more than L, so the ninth finds no own release full
    pace = cfg["L"] // (REL_ENTRIES - 1) + 10
    header_offsets = set()
    free_offsets = set()

    for ending in ("closing", "abort"):
        for delay in range(2, 26):
            await env.reset()
            await env.cycles(3)
            env.free_plan = {REL_ENTRIES: delay}
            exp = Experiment(env, cfg)
            env.send(exp.round())

            # Every second round closes an epoch. The ninth closing beat
            # follows the eighth at once, and one entry is freed a number of
            # cycles after the eighth.
            for close in range(1, REL_ENTRIES + 1):
                await env.drain(extra=pace)
                env.send(exp.round())
                if close < REL_ENTRIES:
                    env.send(exp.round())
            done = len(env.accepted) + 2
            if ending == "closing":
                env.send(exp.closing())
            else:
                exp.advance()
                env.send(exp.round())
            await env.drain(extra=20)

            closes = [a for a in env.accepted[done - 2:] if a[3]]
            assert len(closes) == 2, closes
            eighth, ninth = closes[0][0], closes[1][0]
            free_cycle = eighth + delay
            last_free = [r for r in env.reservations if r > eighth][0]
            assert ninth > free_cycle and len(env.table) == REL_ENTRIES, (ninth, free_cycle)
            free_offsets.add(free_cycle - last_free)
            if ending == "closing":
                header_offsets.add(env.accepted[done][0] - last_free)
    env.check()
    dut._log.info(f"header offsets {sorted(header_offsets)}, free offsets {sorted(free_offsets)}")

    # the header meets the last free reservation, and the entry comes back
    # in every cycle around it
    assert 0 in header_offsets, header_offsets
    assert set(range(-3, 6)) <= free_offsets, free_offsets


@cocotb.test()
async def test_reset_tail(dut):
    """A packet tail after a core reset never starts an experiment."""
    env = await start(dut, 16)
    d = 11
    assert dmax() >= d, "needs packets of three beats or more"
    cfg = scaled_config(d)
    env.cfg = cfg
    exp = Experiment(env, cfg)
    env.send(exp.round())
    env.send(exp.round())
    await env.drain()
    # reset after the header and one payload beat; the tail looks like round 0
    # and carries no marker
    packet = exp.round()
    tail = [((w & ~0xFFFF) if k else w, last, user)
            for k, (w, last, user) in enumerate(packet)]
    env.send(tail[:2])
    await env.drain(extra=2)
    env.engines_ready = False
    await env.reset()
    env.send(tail[2:] if len(tail) > 2 else [(0, True)])
    env.send([(0, False, 1), (0, True, 0)])
    await env.cycles(30)
    env.engines_ready = True
    await env.drain()
    assert not env.model.active and not int(dut.flags_o.value) >> 10 & 1
    assert not env.stats("start")[1:]
    assert len(env.stats("drop")) == 2
    # round 0 in the first cycle after reset, engines already ready
    await env.reset()
    reset_end = env.cycle
    done = len(env.accepted)
    exp = Experiment(env, cfg)
    env.send(exp.round())
    env.send(exp.closing())
    await env.drain()
    assert env.accepted[done][0] <= reset_end + 2
    env.check()
    assert len(env.stats("start")) == 2


@cocotb.test()
async def test_reset_midtraffic(dut):
    """Core resets at random points of random traffic."""
    env = await start(dut, 17)
    d = min(7, dmax())
    for trial in range(6):
        cfg = scaled_config(d, env.rng.choice("XZ"), env.rng.choice("XZ"))
        env.gap = 0.2
        await run_experiment(env, cfg, 3 * d, density=0.2)
        await env.cycles(env.rng.randint(10, 400))
        env.queue.clear()
        await env.reset(env.rng.randint(8, 12))
        await env.cycles(3)
    await run_experiment(env, scaled_config(d), 2 * d)
    await env.drain()
    env.check()


async def jump(env, exp, index):
    """Continue the running experiment at index, through the RTL state."""
    await env.drain(extra=2)
    prev = ROUND_MASK if index == 1 else index - 1
    env.dut.u_ingest.prev_round_q.value = prev
    env.dut.u_ingest.next_round_q.value = index
    env.model.prev_round = prev
    env.model.next_round = index
    exp.index = index


@cocotb.test()
async def test_index_wrap(dut):
    """The index after 32,767 is 1, and 0, 2 or 32,767 there abort."""
    env = await start(dut, 18, cycle_base=(1 << 32) - 3000)
    cfg = scaled_config(3, c=2, u=3)
    env.cfg = cfg
    exp = await run_experiment(env, cfg, 3, closing=False)
    await jump(env, exp, ROUND_MASK - 1)
    for _ in range(5):
        env.send(exp.round())
    env.send(exp.closing())
    await env.drain()
    rounds = [e["round"] for e in env.model.exp_events[-6:]]
    assert rounds == [ROUND_MASK - 1, ROUND_MASK, 1, 2, 3, 4], rounds
    assert not [n for n in ABORTS if env.stats(n)]
    for bad, name in ((0, "abort_restart"), (2, "abort_gap"), (ROUND_MASK, "abort_dup")):
        exp = await run_experiment(env, cfg, 2, closing=False)
        await jump(env, exp, ROUND_MASK)
        env.send(exp.round())
        exp.index = bad
        env.send(exp.round())
        await env.drain()
        assert len(env.stats(name)) == 1, name
        assert env.model.exp_events[-2]["round"] == ROUND_MASK
    env.check()


# =============================================================================
# Builds
# =============================================================================

SOURCES = [
    sbq_runner.RTL / "sbq_pkg.sv",
    sbq_runner.RTL / "sbq_ingest_unpack.sv",
    sbq_runner.RTL / "sbq_ingest.sv",
    sbq_runner.TB / "sbq_ingest_tb.sv",
]


def run_build(d_max, testcase=None):
    results = sbq_runner.run(
        toplevel="sbq_ingest_tb",
        sources=[str(s) for s in SOURCES],
        test_module="test_ingest",
        build_name=f"ingest_dmax{d_max}",
        parameters={"DMax": d_max, "NumEngines": 4},
        testcase=testcase,
        extra_env={"SBQ_DMAX": str(d_max)},
    )
    tests, failed = get_results(results)
    assert tests > 0 and failed == 0, f"{failed} of {tests} tests failed"


def test_ingest_dmax11():
    run_build(11)


def test_ingest_dmax17():
    run_build(17, ["test_rounds_random", "test_header_errors", "test_reset_tail",
                   "test_reset_midtraffic", "test_header_marker"])


def test_ingest_dmax3():
    run_build(3, ["test_rounds_random", "test_round0_bases", "test_closing_readout",
                  "test_admission_holds", "test_release_room", "test_index_wrap",
                  "test_header_marker", "test_flags_reject"])
