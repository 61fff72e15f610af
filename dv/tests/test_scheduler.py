# =============================================================================
# test_scheduler.py : window scheduler unit tests and window-scheme model
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
import sbq_runner  # noqa: E402

# =============================================================================
# Specification constants
# =============================================================================

DOC = Path(__file__).resolve().parents[2] / "doc"


def spec_constant(document, name):
    """Value of a constant from a list-table row of the specification."""
    lines = (DOC / document).read_text().splitlines()
    for i, line in enumerate(lines):
        if line.strip() == f"* - ``{name}``":
            return int(lines[i + 1].strip().lstrip("- ").split()[0].replace(",", ""))
    raise KeyError(name)


def spec_row(document, name):
    """Values of a list-table row of the specification, after its name."""
    lines = (DOC / document).read_text().splitlines()
    for i, line in enumerate(lines):
        if line.strip() == f"* - ``{name}``":
            values = []
            for cell in lines[i + 1:]:
                cell = cell.strip()
                if cell.startswith("*") or not cell.startswith("-"):
                    break
                values.append(cell.lstrip("- "))
            return values
    raise KeyError(name)


TAIL = spec_constant("interface.rst", "Tail")
DISPATCH_SLACK = spec_constant("interface.rst", "DispatchSlack")
ABORT_CYCLES = spec_constant("interface.rst", "AbortCycles")
PICK_LATENCY = spec_constant("interface.rst", "PickLatency")
SCRUB_DIVISOR = spec_constant("interface.rst", "ScrubDivisor")
COST_START = spec_constant("decoder.rst", "CostStart")
COST_LOAD = spec_constant("decoder.rst", "CostLoad")
COST_FINISH = spec_constant("decoder.rst", "CostFinish")
# CostSlab per graph mode: phenomenological, circuit-level
COST_SLAB = [int(v) for v in spec_row("decoder.rst", "CostSlab")[:2]]
GRAPH_PHEN, GRAPH_CIRCUIT = 0, 1
NEED_BASE = COST_START + COST_FINISH + DISPATCH_SLACK
# SlabWait is given as VPL plus a number of cycles
SLAB_WAIT_EXTRA = int(spec_row("interface.rst", "SlabWait")[0].split("+")[1].split("`")[0])
WIN_ENTRIES = 16
WIN_W = 4
REL_ENTRIES = 8
MASK32 = (1 << 32) - 1

KIND_A, KIND_B, KIND_F = 0, 1, 2
EVT_ROUND, EVT_CLOSING, EVT_ABORT = 0, 1, 2

# flags bit order of win_flags_t, bit 0 first
FLAG_OVERFLOW, FLAG_NOT_DECODED, FLAG_DUPLICATED = 1, 2, 4
FLAG_VOTED, FLAG_MISMATCH, FLAG_ABORTED = 8, 16, 32


def scaled(d):
    """Round period, L and BUDGET of the scaled test rates."""
    period = 40 * max(d + 1, 6)
    return period, 2 * d * period, d * period - 280


def popcount(value):
    return bin(value).count("1")


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value & (1 << 31) else value


# =============================================================================
# Window scheme model
# =============================================================================


class Window:
    """One window of the scheme, as the specification defines it."""

    def __init__(self, exp, basis, kind, k, lo, hi, commit_lo, commit_hi):
        self.exp = exp
        self.basis = basis
        self.kind = kind
        self.k = k
        self.lo = lo                  # first layer (round ordinal)
        self.hi = hi                  # last layer, inclusive
        self.commit_lo = commit_lo
        self.commit_hi = commit_hi
        self.alone = False
        self.epoch = None
        self.section = None
        self.deadline = None
        self.defects = 0
        self.lower_open = 0
        self.upper_open = 0
        self.lo_neighbour = None      # A window handing off into art_lo
        self.hi_neighbour = None      # A window handing off into art_hi
        # observed
        self.win = None
        self.launches = []
        self.finals = 0
        self.final_flags = 0
        self.cross_lo = 0
        self.cross_hi = 0
        self.lo_target = None
        self.hi_target = None

    @property
    def layers(self):
        return self.hi - self.lo + 1

    def key(self):
        return (self.basis, self.kind, self.exp.index(self.commit_lo),
                self.deadline)

    def descriptor(self):
        """Engine descriptor fields per window kind."""
        n = self.layers
        c, u = self.exp.c, self.exp.u
        if self.kind == KIND_A:
            base = 0 if self.k == 0 else u
            return dict(layers=n, lower_open=self.lower_open, upper_open=1,
                        space_lo=base, space_hi=base + c - 1,
                        time_lo=base, time_hi=base + c,
                        cross_lo_en=0 if self.k == 0 else 1,
                        cross_lo_layer=base if self.k else 0,
                        cross_hi_en=1, cross_hi_layer=base + c)
        time_lo = 0 if self.alone else 1
        time_hi = n if self.upper_open else n - 1
        return dict(layers=n, lower_open=self.lower_open,
                    upper_open=self.upper_open, space_lo=0, space_hi=n - 1,
                    time_lo=time_lo, time_hi=time_hi, cross_lo_en=0,
                    cross_lo_layer=0, cross_hi_en=0, cross_hi_layer=0)

    def art(self):
        lo = self.lo_neighbour.cross_hi if self.lo_neighbour else 0
        hi = self.hi_neighbour.cross_lo if self.hi_neighbour else 0
        return lo, hi

    def slab_words(self):
        """Weight words loaded at dispatch: (d + 1) * HALF in circuit mode."""
        if self.exp.graph != GRAPH_CIRCUIT:
            return 0
        return (self.exp.d + 1) * ((self.exp.d_max + 1) // 2)

    def need(self):
        lo, hi = self.art()
        return (NEED_BASE + COST_SLAB[self.exp.graph] * self.slab_words() +
                COST_LOAD * (self.defects + popcount(lo) + popcount(hi)))

    def wait(self):
        """Room for a port wait behind another slab stream, circuit mode."""
        if self.exp.graph != GRAPH_CIRCUIT:
            return 0
        vpl = ((self.exp.d_max + 1) ** 2 + 1) // 2
        return vpl + SLAB_WAIT_EXTRA

    def latest(self):
        """Latest dispatch cycle."""
        return (self.deadline - self.need() - self.wait()) & MASK32

    def name(self):
        kind = "ABF"[self.kind]
        return f"{kind}{self.k}{'XZ'[self.basis]}@exp{self.exp.ordinal}"


class Experiment:
    """Rounds of one experiment and the windows and epochs they imply."""

    def __init__(self, ordinal, d, c, u, latency, budget, init_basis=0,
                 readout_basis=0, graph=GRAPH_PHEN, bank=0, d_max=5):
        self.ordinal = ordinal
        self.d, self.c, self.u = d, c, u
        self.graph, self.bank, self.d_max = graph, bank, d_max
        self.p = c + u
        self.latency = latency
        self.budget = budget
        self.init_basis = init_basis
        self.readout_basis = readout_basis
        self.rounds = []              # dicts: index, slot, cycle, stamp, counts
        self.end = None               # dict: kind, cycle, index, slot, counts
        self._cache = None
        self._objects = {}

    def window(self, basis, kind, k, lo, hi, commit_lo, commit_hi):
        """Window object of the scheme, kept across rebuilds."""
        key = (basis, kind, k)
        w = self._objects.get(key)
        if w is None:
            w = Window(self, basis, kind, k, lo, hi, commit_lo, commit_hi)
            self._objects[key] = w
        w.lo, w.hi, w.commit_lo, w.commit_hi = lo, hi, commit_lo, commit_hi
        return w

    def index(self, ordinal):
        """Round index of a round ordinal: 0, then 1 .. 32767, then 1 again."""
        if ordinal == 0:
            return 0
        return (ordinal - 1) % 32767 + 1

    def add_round(self, rnd):
        self.rounds.append(rnd)
        self._cache = None

    def finish(self, end):
        self.end = end
        self._cache = None

    def count(self, ordinal, basis):
        if ordinal < len(self.rounds):
            return self.rounds[ordinal]["counts"][basis]
        return self.end["counts"][basis]

    def build(self):
        if self._cache is not None:
            return self._cache
        p, c, u = self.p, self.c, self.u
        n = len(self.rounds)
        num_a = n // p
        windows, epochs = [], []
        a_win = {}
        b_win = {}
        for k in range(num_a):
            close = self.rounds[(k + 1) * p - 1]
            epochs.append(dict(epoch=k, cycle=close["cycle"],
                               round=close["index"], stamp=close["stamp"],
                               final=0, aborted=0,
                               sections=2 if k == 0 else 4))
            for b in (0, 1):
                lo = 0 if k == 0 else k * p - u
                w = self.window(b, KIND_A, k, lo, (k + 1) * p - 1,
                                k * p, k * p + c - 1)
                w.lower_open = 1 if k > 0 or b != self.init_basis else 0
                w.upper_open = 1
                w.epoch = k
                w.section = 2 + b
                w.deadline = (close["cycle"] + self.latency - TAIL -
                              self.budget) & MASK32
                a_win[(k, b)] = w
                windows.append(w)
        ended = self.end is not None
        for k in range(num_a):
            if k + 1 < num_a or ended:
                for b in (0, 1):
                    final = k + 1 == num_a
                    readout = (ended and final and self.end["kind"] == "closing"
                               and b == self.readout_basis)
                    hi = (k + 1) * p - 1 if not final else n - 1 + readout
                    w = self.window(b, KIND_F if final else KIND_B, k,
                                    k * p + c, hi, k * p + c, hi)
                    w.lower_open = 0
                    w.upper_open = 0 if (not final or readout) else 1
                    w.lo_neighbour = a_win[(k, b)]
                    w.hi_neighbour = None if final else a_win[(k + 1, b)]
                    b_win[(k, b)] = w
                    windows.append(w)
        if ended and num_a == 0:
            for b in (0, 1):
                readout = self.end["kind"] == "closing" and b == self.readout_basis
                hi = n - 1 + readout
                w = self.window(b, KIND_F, -1, 0, hi, 0, hi)
                w.alone = True
                w.lower_open = 1 if b != self.init_basis else 0
                w.upper_open = 0 if readout else 1
                windows.append(w)
        if ended:
            epochs.append(dict(epoch=num_a, cycle=self.end["cycle"],
                               round=self.end["index"],
                               stamp=self.end["stamp"], final=1,
                               aborted=int(self.end["kind"] == "abort"),
                               sections=2))
        # epochs, deadlines and defect counts of the later windows
        for w in windows:
            if w.kind != KIND_A:
                epoch = epochs[w.k + 1] if not w.alone else epochs[0]
                w.epoch = epoch["epoch"]
                w.section = w.basis
                w.deadline = (epoch["cycle"] + self.latency - TAIL) & MASK32
            w.defects = sum(self.count(r, w.basis) for r in range(w.lo, w.hi + 1))
        for e in epochs:
            e["release"] = (e["cycle"] + self.latency) & MASK32
        self._cache = (windows, epochs)
        return self._cache

    def covers(self, ordinal):
        """Cover count the ingest gives a round slot."""
        return 1 if ordinal % self.p < self.c else 3


# =============================================================================
# Testbench
# =============================================================================


class Bench:
    def __init__(self, dut, seed, engine_time=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.d_max = int(dut.DMax.value)
        self.engines = int(dut.NumEngines.value)
        self.ring = 7 * self.d_max
        self.vpl = ((self.d_max + 1) ** 2 + 1) // 2
        self.engine_time = engine_time or (lambda w, e: self.rng.randint(20, 90))
        self.final_delay = lambda w: 2
        self.scrub_time = lambda: self.rng.randint(1, 4)
        self.rd_ready_prob = 0.8
        self.errors = []
        self.reset_models()

    # -------------------------------------------------------------------------
    # model state
    # -------------------------------------------------------------------------

    def reset_models(self):
        self.tick = 0
        self.now = 0
        self.last_sent = None
        self.experiments = []
        self.events = []              # (earliest cycle, event dict, action)
        self.slot_ptr = 0
        self.covers = [[0] * self.ring for _ in range(2)]
        self.rel_busy = {}            # rel id -> free cycle
        self.eng = [dict(state="idle", win=None, result=None, aborted=False,
                         scrub=0, hung=False, dispatched=None)
                    for _ in range(self.engines)]
        self.eng_en = (1 << self.engines) - 1
        self.retired = 0
        self.partner_strikes = 0      # partners_i, one word per engine
        self.ready = (1 << self.engines) - 1
        self.hang_next = set()
        self.launched = {}            # win id -> Window
        self.checker = {}             # win id -> copy record
        self.finals = []              # (cycle, win id)
        self.requeues = []            # (cycle, win id) sent back by the checker
        self.requeue_log = []         # (cycle, Window)
        self.strand = lambda w: False
        self.handoff = [dict(lo_ok=0, hi_ok=0, art_lo=0, art_hi=0, carry=0)
                        for _ in range(WIN_ENTRIES)]
        self.handoff_next = []        # updates applied next cycle
        self.art_read = 0
        self.written = {}
        self.windows_seen = []
        self.final_log = []
        self.dispatch_log = []        # (cycle, window, copies)
        self.drops = []
        self.preempted = []
        self.aborts = []
        self.not_decoded = []
        self.releases = []
        self.epochs_seen = []
        self.launch_count = 0
        self.win_free = 0
        self.pending_relaunch = set()
        self.dispatch_pending = None
        self.launch_seen = None
        self.rd_busy_until = [0, 0]
        self.slab_busy_until = [0, 0]
        self.slab_streams = []        # (tick, basis, words)
        self.beside_log = []          # windows dispatched beside their port's slab stream
        self.eligible_now = 0
        self.eligible_seen = 0
        self.partners_now = 0
        self.partners_seen = 0

    def error(self, text):
        self.errors.append(f"cycle {self.now:#x}: {text}")
        self.dut._log.error(text)

    # -------------------------------------------------------------------------
    # stimulus
    # -------------------------------------------------------------------------

    def experiment(self, d, c=None, u=None, latency=None, budget=None,
                   init_basis=0, readout_basis=0, graph=GRAPH_PHEN, bank=0):
        period, lat, bud = scaled(d)
        exp = Experiment(len(self.experiments), d, c or d, u or d,
                         latency or lat, budget or bud, init_basis,
                         readout_basis, graph, bank, self.d_max)
        self.experiments.append(exp)
        return exp

    def counts(self, d, heavy=False):
        s = (d * d - 1) // 2
        top = s if heavy else 2
        return [self.rng.randint(0, top), self.rng.randint(0, top)]

    def add_rounds(self, exp, count, period, start=None, heavy=False):
        """Queue count rounds of exp, one per period."""
        at = start if start is not None else self.next_time(period)
        for _ in range(count):
            self.events.append(dict(at=at, kind=EVT_ROUND, exp=exp,
                                    counts=self.counts(exp.d, heavy)))
            at += period
        return at

    def add_end(self, exp, kind, at):
        counts = [0, 0]
        if kind == "closing":
            counts[exp.readout_basis] = self.rng.randint(0, 3)
        self.events.append(dict(at=at, kind=EVT_CLOSING if kind == "closing"
                                else EVT_ABORT, exp=exp, counts=counts))

    def next_time(self, gap):
        if not self.events:
            return self.tick + 4
        return self.events[-1]["at"] + gap

    # -------------------------------------------------------------------------
    # per-cycle drive
    # -------------------------------------------------------------------------

    def put(self, name, value):
        """Write an input only when it changes."""
        if self.written.get(name) != value:
            self.written[name] = value
            getattr(self.dut, name).value = value

    def drive(self):
        # handoff updates registered last cycle
        for update in self.handoff_next:
            update()
        self.handoff_next = []

        # ingest event, held like the ingest holds a header
        evt_valid = 0
        if self.events and self.events[0]["at"] <= self.tick and self.can_send():
            self.send(self.events.pop(0))
            evt_valid = 1
        self.put("evt_valid_i", evt_valid)

        # engines
        idle = result = 0
        for e, eng in enumerate(self.eng):
            if eng["state"] == "busy" and eng["result"] == self.tick:
                result |= 1 << e
            if eng["state"] == "idle":
                idle |= 1 << e
        self.put("idle_i", idle)
        self.put("ready_i", self.ready)
        self.put("result_valid_i", result)
        self.result_now = result
        self.put("eng_en_i", self.eng_en)
        self.put("retired_i", self.retired)
        self.put("partners_i", self.partner_strikes)
        # the scheduler sees enables and retirements a cycle late
        self.eligible_seen = self.eligible_now
        self.eligible_now = self.eng_en & ~self.retired
        self.partners_seen = self.partners_now
        self.partners_now = self.partner_strikes

        # checker finals, one per cycle
        final = None
        if self.finals and self.finals[0][0] <= self.tick:
            final = self.finals.pop(0)[1]
        self.put("final_valid_i", int(final is not None))
        if final is not None:
            self.put("final_win_i", final)
        self.final_now = final

        # checker requeues, never with a final in the same cycle
        requeue = None
        if final is None and self.requeues and self.requeues[0][0] <= self.tick:
            requeue = self.requeues.pop(0)[1]
        self.put("requeue_valid_i", int(requeue is not None))
        if requeue is not None:
            self.put("requeue_win_i", requeue)
        self.requeue_now = requeue

        # handoff masks and the registered read port
        lo_ok = hi_ok = 0
        for w, slot in enumerate(self.handoff):
            lo_ok |= slot["lo_ok"] << w
            hi_ok |= slot["hi_ok"] << w
        self.put("lo_ok_i", lo_ok)
        self.put("hi_ok_i", hi_ok)
        slot = self.handoff[self.art_read]
        self.put("art_lo_i", slot["art_lo"])
        self.put("art_hi_i", slot["art_hi"])
        self.put("carry_i", slot["carry"])

        # round buffer and release timer
        # a port is busy from the cycle after a request until its stream
        # ends, and ready falls only on a request, as in the round buffer
        self.rd_ready = [int(self.tick >= self.rd_busy_until[b]) for b in (0, 1)]
        self.put("rd_req_ready_i", self.rd_ready[0] | (self.rd_ready[1] << 1))
        # a slab stream is busy from the cycle after its request to its
        # last beat, as the slab feed reports it
        slab_busy = [int(self.tick < self.slab_busy_until[b]) for b in (0, 1)]
        self.put("slab_busy_i", slab_busy[0] | (slab_busy[1] << 1))
        free = [r for r in range(REL_ENTRIES) if r not in self.rel_busy]
        self.put("rel_free_i", int(bool(free)))
        self.put("rel_free_id_i", free[0] if free else 0)

    def can_send(self):
        evt = self.events[0]
        # a round 0 whose header ingest admitted with the abort it revealed
        # waits for no free entry
        if not self.win_free and not evt.get("admitted"):
            return False
        if len(self.rel_busy) >= REL_ENTRIES:
            return False
        slot = self.slot_ptr
        if evt["kind"] != EVT_ABORT and any(self.covers[b][slot] for b in (0, 1)):
            return False
        return self.last_sent is None or self.tick - self.last_sent >= 2

    def send(self, evt):
        dut = self.dut
        exp = evt["exp"]
        self.last_sent = self.tick
        stamp = self.rng.getrandbits(48)
        if evt["kind"] == EVT_ROUND:
            ordinal = len(exp.rounds)
            rnd = dict(index=exp.index(ordinal), slot=self.slot_ptr,
                       cycle=self.now, stamp=stamp,
                       counts=evt["counts"])
            exp.add_round(rnd)
            for b in (0, 1):
                self.covers[b][self.slot_ptr] += exp.covers(ordinal)
            dut.evt_kind_i.value = EVT_ROUND
            dut.evt_first_i.value = int(ordinal == 0)
            dut.evt_round_i.value = rnd["index"]
            dut.evt_slot_i.value = self.slot_ptr
            self.slot_ptr = (self.slot_ptr + 1) % self.ring
        elif evt["kind"] == EVT_CLOSING:
            ordinal = len(exp.rounds)
            end = dict(kind="closing", cycle=self.now,
                       index=exp.index(ordinal), slot=self.slot_ptr,
                       stamp=stamp, counts=evt["counts"])
            exp.finish(end)
            self.covers[exp.readout_basis][self.slot_ptr] += 1
            dut.evt_kind_i.value = EVT_CLOSING
            dut.evt_first_i.value = 0
            dut.evt_round_i.value = end["index"]
            dut.evt_slot_i.value = self.slot_ptr
            self.slot_ptr = (self.slot_ptr + 1) % self.ring
        else:
            last = exp.rounds[-1]["index"]
            end = dict(kind="abort", cycle=self.now, index=last,
                       slot=self.slot_ptr, stamp=stamp, counts=[0, 0])
            exp.finish(end)
            dut.evt_kind_i.value = EVT_ABORT
            dut.evt_first_i.value = 0
            dut.evt_round_i.value = last
            dut.evt_slot_i.value = self.slot_ptr
        dut.evt_stamp_i.value = stamp
        dut.evt_count_x_i.value = evt["counts"][0]
        dut.evt_count_z_i.value = evt["counts"][1]
        dut.xcfg_d_i.value = exp.d
        dut.xcfg_c_i.value = exp.c
        dut.xcfg_u_i.value = exp.u
        dut.xcfg_latency_i.value = exp.latency
        dut.xcfg_budget_i.value = exp.budget
        dut.xcfg_init_basis_i.value = exp.init_basis
        dut.xcfg_readout_basis_i.value = exp.readout_basis
        dut.xcfg_graph_i.value = exp.graph
        dut.xcfg_bank_i.value = exp.bank

    # -------------------------------------------------------------------------
    # per-cycle sample
    # -------------------------------------------------------------------------

    def sample(self):
        dut = self.dut
        status = int(dut.status_o.value)
        n = self.engines
        self.win_free = status & 1
        self.launch_seen = None
        if self.dispatch_pending is not None and not (status >> 2) & 1:
            self.dispatch_pending = None
            self.error("dispatch without its launch in the next cycle")
        if not (status >> 1) & 0xFF and not status >> (9 + WIN_W) and self.art_read == (status >> 9) & 15:
            self.art_read = (status >> 9) & 15
            self.on_results()
            self.after_sample()
            return
        if status >> 1 & 1:
            self.on_epoch()
        # the launch of a dispatched window follows in the next cycle
        if status >> 2 & 1:
            self.on_launch()
        if self.dispatch_pending is not None:
            self.apply_dispatch()
        dispatch = (status >> (9 + WIN_W)) & ((1 << n) - 1)
        if dispatch:
            self.on_dispatch(dispatch)
        rd_valid = (status >> 7) & 3
        for b in (0, 1):
            if (rd_valid >> b) & 1 and self.rd_ready[b] and not dispatch:
                self.error("round buffer request without a dispatch")
            if (rd_valid >> b) & 1 and not self.rd_ready[b]:
                self.error("round buffer request while the port is busy")
            if (rd_valid >> b) & 1:
                if self.rd_ready_prob >= 1.0:
                    length = self.rng.randint(2, 4)
                else:
                    length = self.rng.randint(2, int(8 / self.rd_ready_prob))
                # A circuit-level window also starts the slab stream of its
                # port: reads from the cycle after the request, beats two
                # cycles behind them. The round-buffer ready covers the
                # defect stream only, so a circuit-level request must find
                # the slab stream ended.
                snap = self.dispatch_pending
                if snap is not None and snap["graph"] == GRAPH_CIRCUIT:
                    if self.tick < self.slab_busy_until[b]:
                        self.error("circuit-level request while the slab "
                                   "stream of its port runs")
                    words = (snap["d"] + 1) * ((self.d_max + 1) // 2)
                    self.slab_streams.append((self.tick, b, words))
                    self.slab_busy_until[b] = self.tick + words + 3
                self.rd_busy_until[b] = self.tick + 1 + length
        if status >> 3 & 1:
            self.on_drop(int(dut.drop_engine_o.value), int(dut.drop_win_o.value))
        aborts = (status >> (9 + WIN_W + n)) & ((1 << n) - 1)
        if aborts:
            self.on_abort(aborts)
        self.on_results()
        if status >> 4 & 1:
            w = int(dut.clear_win_o.value)
            self.handoff_next.append(lambda w=w: self.handoff[w].update(
                lo_ok=0, hi_ok=0, art_lo=0, art_hi=0, carry=0))
        if status >> 5 & 1:
            self.on_release()
        self.art_read = (status >> 9) & 15
        self.after_sample()

    def after_sample(self):
        if self.final_now is not None:
            self.on_final(self.final_now)
        if self.requeue_now is not None:
            self.on_requeue(self.requeue_now)
        self.check_deadline_aborts()
        # release timer frees entries after their record
        if self.rel_busy:
            for rel, until in list(self.rel_busy.items()):
                if signed32(self.now - until) >= 0:
                    del self.rel_busy[rel]

    # -------------------------------------------------------------------------
    # monitors
    # -------------------------------------------------------------------------

    def find_window(self, basis, kind, first_round, deadline, launch=None):
        found = []
        for exp in reversed(self.experiments):
            windows, _ = exp.build()
            for w in windows:
                if (w.basis == basis and w.kind == kind and
                        exp.index(w.commit_lo) == first_round and
                        w.deadline == deadline):
                    found.append(w)
        # Windows of two experiments can match on all of these when random
        # L and round times meet. The other fields of the launch and a
        # window still waiting for its launch then decide.
        if len(found) > 1 and launch is not None:
            room = signed32(deadline - self.now + 1)
            for keep in (
                    lambda w: w.exp.d == launch["d"],
                    lambda w: w.exp.index(w.commit_hi) == launch["last"],
                    lambda w: launch["limit"] in (0, min(w.exp.budget, room)),
                    lambda w: w.finals == 0 and (
                        w.win is None or w.win in self.pending_relaunch)):
                found = [w for w in found if keep(w)] or found
        return found[0] if found else None

    def on_epoch(self):
        dut = self.dut
        got = dict(rel=int(dut.epoch_rel_o.value),
                   release=int(dut.epoch_release_o.value),
                   stamp=int(dut.epoch_stamp_o.value),
                   round=int(dut.epoch_round_o.value),
                   final=int(dut.epoch_final_o.value),
                   aborted=int(dut.epoch_aborted_o.value),
                   d=int(dut.epoch_d_o.value),
                   epoch=int(dut.epoch_index_o.value),
                   sections=int(dut.epoch_sections_o.value))
        if got["rel"] in self.rel_busy:
            self.error(f"release entry {got['rel']} allocated twice")
        self.rel_busy[got["rel"]] = (got["release"] + 20) & MASK32
        self.epochs_seen.append((self.now, got))

    def check_epochs(self, exp):
        _, epochs = exp.build()
        seen = [g for _, g in self.epochs_seen if g.get("exp") is exp]
        if len(seen) != len(epochs):
            self.error(f"exp{exp.ordinal}: {len(seen)} epochs, model {len(epochs)}")
        for got, want in zip(seen, epochs):
            for field in ("release", "stamp", "round", "final", "aborted",
                          "epoch", "sections"):
                if got[field] != want[field]:
                    self.error(f"exp{exp.ordinal} epoch {want['epoch']}: {field} "
                               f"{got[field]} != {want[field]}")
            if got["d"] != exp.d:
                self.error(f"epoch d {got['d']} != {exp.d}")

    def tag_epochs(self):
        """Assign every observed epoch to its experiment by release cycle."""
        for exp in self.experiments:
            _, epochs = exp.build()
            # the stamp tells apart epochs of two experiments released in
            # one cycle, which the bench does not space
            releases = {(e["release"], e["stamp"]): e for e in epochs}
            for _, got in self.epochs_seen:
                key = (got["release"], got["stamp"])
                if "exp" not in got and key in releases:
                    got["exp"] = exp
                    releases[key]["rel"] = got["rel"]

    def on_launch(self):
        dut = self.dut
        win = int(dut.ln_win_o.value)
        basis = int(dut.ln_basis_o.value)
        kind = int(dut.ln_kind_o.value)
        first = int(dut.ln_first_round_o.value)
        deadline = int(dut.ln_deadline_o.value)
        copies = int(dut.ln_copies_o.value)
        w = self.find_window(basis, kind, first, deadline, dict(
            d=int(dut.ln_d_o.value), last=int(dut.ln_last_round_o.value),
            limit=int(dut.ln_limit_o.value)))
        if w is None:
            self.error(f"launch of unknown window {win}: basis {basis} kind "
                       f"{kind} first {first} deadline {deadline}")
            return
        exp = w.exp
        self.launch_count += 1
        if w.win is not None and w.win != win:
            self.error(f"{w.name()} launched as {win}, was {w.win}")
        w.win = win
        w.launches.append((self.now, copies))
        self.launched[win] = w
        last = int(dut.ln_last_round_o.value)
        if last != exp.index(w.commit_hi):
            self.error(f"{w.name()} last round {last} != {exp.index(w.commit_hi)}")
        if int(dut.ln_d_o.value) != exp.d:
            self.error(f"{w.name()} distance {int(dut.ln_d_o.value)}")
        if int(dut.ln_section_o.value) != w.section:
            self.error(f"{w.name()} section {int(dut.ln_section_o.value)}")
        # dependencies
        slot = self.handoff[win]
        if w.kind == KIND_B and not (slot["lo_ok"] and slot["hi_ok"]):
            self.error(f"{w.name()} launched before both A results")
        if w.kind == KIND_F and not w.alone and not slot["lo_ok"]:
            self.error(f"{w.name()} launched before the A result")
        carry = int(dut.ln_carry_o.value)
        want_carry = 0
        for a in (w.lo_neighbour, w.hi_neighbour):
            if a is not None:
                want_carry |= a.final_flags
        if w.kind == KIND_F and exp.end and exp.end["kind"] == "abort":
            want_carry |= FLAG_ABORTED
        if carry != want_carry:
            self.error(f"{w.name()} carry {carry:#x} != {want_carry:#x}")
        if w.kind == KIND_A:
            w.lo_target = (int(dut.ln_lo_target_o.value)
                           if int(dut.ln_lo_target_en_o.value) else None)
            w.hi_target = (int(dut.ln_hi_target_o.value)
                           if int(dut.ln_hi_target_en_o.value) else None)
            if (w.lo_target is None) != (w.k == 0):
                self.error(f"{w.name()} lower target enable")
        need = w.need()
        # the launch leaves the cycle after the dispatch or the decision
        room = signed32(deadline - self.now + 1)
        if copies == 0:
            self.not_decoded.append((self.now, w))
            hopeless = need > exp.budget
            if not hopeless and room >= need + w.wait() + 24:
                if os.environ.get("SBQ_DEBUG"):
                    u = self.dut.u_scheduler
                    self.dut._log.info(f"rtl latest {int(u.u_qualify.latest_q[win].value):#x} deadline {deadline:#x} now {self.now:#x} defects {w.defects}")
                self.error(f"{w.name()} not decoded with room {room} need {need}")
        else:
            limit = int(dut.ln_limit_o.value)
            want = min(exp.budget, room)
            if limit != want:
                self.error(f"{w.name()} limit {limit} != {want}")
            if limit < need or room < need:
                self.error(f"{w.name()} dispatched with limit {limit} need {need}")
        # checker copy record
        rec = self.checker.get(win)
        if rec is not None and not rec["relaunch"]:
            self.error(f"window {win} launched while in flight")
        self.pending_relaunch.discard(win)
        self.checker[win] = dict(window=w, copies=set(
            e for e in range(self.engines) if (copies >> e) & 1),
            results={}, dropped=set(), relaunch=False,
            primary=int(dut.ln_primary_o.value))
        self.launch_seen = dict(win=win, copies=copies,
                                limit=int(dut.ln_limit_o.value))
        if copies == 0:
            self.schedule_final(win)
        self.windows_seen.append(w)

    def on_dispatch(self, copies):
        """Record a dispatch; it is checked against its launch next cycle."""
        dut = self.dut
        names = ["win", "basis", "kind", "layers", "lower_open", "upper_open",
                 "space_lo", "space_hi", "time_lo", "time_hi", "cross_lo_en",
                 "cross_lo_layer", "cross_hi_en", "cross_hi_layer", "art_lo",
                 "art_hi", "limit", "d", "w_space", "w_time", "graph", "bank"]
        snap = {name: int(getattr(dut, f"dsp_{name}_o").value) for name in names}
        # whether the slab stream of the window's own port still runs
        beside = self.tick < self.slab_busy_until[snap["basis"] & 1]
        snap.update(copies=copies, tick=self.tick, now=self.now, beside=beside,
                    rd_valid=int(dut.rd_req_valid_o.value),
                    rd_ready=list(self.rd_ready),
                    first=int(dut.rd_first_o.value),
                    count=int(dut.rd_count_o.value))
        self.dispatch_pending = snap
        for e in range(self.engines):
            if (copies >> e) & 1:
                eng = self.eng[e]
                if eng["state"] != "idle" or not (self.eligible_seen >> e) & 1:
                    self.error(f"engine {e} not available for window {snap['win']}")
                eng.update(state="busy", win=snap["win"], window=None, aborted=False,
                           result=None, dispatched=self.tick)

    def apply_dispatch(self):
        snap = self.dispatch_pending
        self.dispatch_pending = None
        launch = self.launch_seen
        self.launch_seen = None
        win = snap["win"]
        copies = snap["copies"]
        w = self.launched.get(win)
        if w is None or launch is None or launch["win"] != win:
            self.error(f"dispatch of window {win} without its launch")
            return
        self.dispatch_log.append((snap["now"], w, copies))
        if snap["beside"]:
            self.beside_log.append(w)
        want = w.descriptor()
        for name in ("layers", "lower_open", "upper_open", "space_lo", "space_hi",
                     "time_lo", "time_hi", "cross_lo_en", "cross_lo_layer",
                     "cross_hi_en", "cross_hi_layer"):
            if snap[name] != want[name]:
                self.error(f"{w.name()} {name} {snap[name]} != {want[name]}")
        if (snap["d"], snap["w_space"], snap["w_time"]) != (w.exp.d, 2, 3):
            self.error(f"{w.name()} distance or weights")
        if (snap["graph"], snap["bank"]) != (w.exp.graph, w.exp.bank):
            self.error(f"{w.name()} graph {snap['graph']} bank {snap['bank']} != "
                       f"{w.exp.graph} {w.exp.bank}")
        if snap["kind"] != w.kind or snap["basis"] != w.basis:
            self.error(f"{w.name()} kind or basis")
        art_lo, art_hi = w.art()
        if snap["art_lo"] != art_lo or snap["art_hi"] != art_hi:
            self.error(f"{w.name()} artificial masks")
        if snap["limit"] != launch["limit"]:
            self.error(f"{w.name()} limit differs from the launch")
        if copies != launch["copies"]:
            self.error(f"{w.name()} copies differ from the launch")
        b = w.basis
        if not ((snap["rd_valid"] >> b) & 1 and snap["rd_ready"][b]):
            self.error(f"{w.name()} dispatched without its round-buffer read")
        first = (snap["first"] >> (b * self.slot_w())) & ((1 << self.slot_w()) - 1)
        count = (snap["count"] >> (b * self.layer_w())) & ((1 << self.layer_w()) - 1)
        if first != w.exp.rounds[w.lo]["slot"] or count != w.layers:
            self.error(f"{w.name()} read range {first}+{count}")
        for e in range(self.engines):
            if (copies >> e) & 1:
                eng = self.eng[e]
                hang = e in self.hang_next
                self.hang_next.discard(e)
                run = None if hang else min(self.engine_time(w, e), snap["limit"])
                eng.update(window=w,
                           result=None if run is None else snap["tick"] + run)

    def slot_w(self):
        return max(1, (self.ring - 1).bit_length())

    def layer_w(self):
        return max(1, (3 * self.d_max + 1).bit_length())

    def on_abort(self, aborts):
        for e in range(self.engines):
            if (aborts >> e) & 1:
                eng = self.eng[e]
                self.aborts.append((self.now, e, eng.get("window")))
                if eng["state"] != "busy":
                    continue
                if eng["result"] is not None and eng["result"] <= self.tick:
                    continue
                delay = self.rng.randint(1, ABORT_CYCLES)
                if eng["result"] is None or eng["result"] > self.tick + delay:
                    eng["result"] = self.tick + delay
                    eng["aborted"] = True

    def on_drop(self, e, win):
        self.drops.append((self.now, e, win))
        rec = self.checker.get(win)
        eng = self.eng[e]
        if rec is None or eng["state"] != "busy" or eng["win"] != win:
            self.error(f"drop of engine {e} window {win} not running")
            return
        if not (self.retired >> e) & 1:
            self.check_preemption(e, win, rec)
        # the scheduler sees results a cycle late, and a result in the
        # cycle of the drop is taken by the checker
        if (self.result_now >> e) & 1 and not (self.retired >> e) & 1:
            return
        self.withdraw(e, win, rec)

    def withdraw(self, e, win, rec):
        rec["copies"].discard(e)
        rec["dropped"].add(e)
        if not rec["copies"] - set(rec["results"]):
            if rec["results"]:
                self.schedule_final(win)
            else:
                rec["relaunch"] = True
                self.pending_relaunch.add(win)

    def struck_seen(self, e):
        """Engine e has a partner strike as the scheduler sees it now."""
        n = self.engines
        return (self.partners_seen >> (e * n)) & ((1 << n) - 1) != 0

    def check_preemption(self, e, win, rec):
        """A preempted copy is the newest extra copy of any window. Within
        the window a copy on an engine with a partner strike goes first,
        then the one taken last, so the primary goes only when it alone is
        struck."""
        live = {}
        for x, eng in enumerate(self.eng):
            r = self.checker.get(eng["win"]) if eng["state"] == "busy" else None
            if r is not None and x in r["copies"] and x not in r["results"] and not eng["aborted"]:
                live.setdefault(eng["win"], []).append(x)
        if len(live.get(win, [])) < 2:
            self.error(f"preemption of the last copy of window {win}: live {live} "
                       f"engines {[(x['state'], x['win'], x['aborted'], x['result'], x['dispatched']) for x in self.eng]} "
                       f"rec {rec['copies']} {rec['results']} {rec['dropped']} tick {self.tick}")
            return
        newest = max(self.eng[live[w][0]]["dispatched"] for w in live if len(live[w]) > 1)
        if self.eng[e]["dispatched"] != newest:
            self.error(f"preempted engine {e} is not the newest extra copy")
        others = [x for x in live[win] if x != e]
        if not self.struck_seen(e) and any(self.struck_seen(x) for x in others):
            self.error(f"preempted the clean copy on engine {e} of window {win}, "
                       f"leaving struck copies on {others}")
        if e == rec["primary"] and not (self.struck_seen(e) and
                                        not any(self.struck_seen(x) for x in others)):
            self.error(f"preempted the primary copy of window {win}")
        self.preempted.append((self.now, rec["window"]))

    def on_results(self):
        for e, eng in enumerate(self.eng):
            if eng["state"] == "busy" and eng["result"] == self.tick:
                win = eng["win"]
                rec = self.checker.get(win)
                eng.update(state="scrub", scrub=self.tick + self.scrub_time())
                # a withdrawn copy can still deliver after its window was
                # launched again, and belongs to no record then
                if rec is None or e in rec["dropped"] or e not in rec["copies"]:
                    continue
                if (self.retired >> e) & 1:
                    # the checker drops the results of a retired engine
                    self.withdraw(e, win, rec)
                    continue
                rec["results"][e] = eng["aborted"]
                if not rec["copies"] - set(rec["results"]):
                    self.schedule_final(win)
            elif eng["state"] == "scrub" and eng["scrub"] <= self.tick:
                eng["state"] = "idle"

    def schedule_final(self, win):
        rec = self.checker[win]
        at = self.tick + self.final_delay(rec["window"])
        # The checker sends a window back when every delivered copy is
        # unusable because its engine was retired after the result, which the
        # strand hook stands for. Aborted copies are never stranded.
        delivered = [e for e, aborted in rec["results"].items() if not aborted]
        if delivered and self.strand(rec["window"]):
            self.requeues.append((at, win))
            self.requeues.sort(key=lambda item: item[0])
            return
        self.finals.append((at, win))
        self.finals.sort(key=lambda item: item[0])

    def on_requeue(self, win):
        rec = self.checker.get(win)
        if rec is None or rec["relaunch"]:
            self.error(f"requeue of window {win} not waiting for its verdict")
            return
        rec["relaunch"] = True
        self.pending_relaunch.add(win)
        self.requeue_log.append((self.now, rec["window"]))

    def on_final(self, win):
        rec = self.checker.pop(win, None)
        if rec is None:
            self.error(f"final of window {win} without launch")
            return
        w = rec["window"]
        w.finals += 1
        self.final_log.append((self.now, w))
        if w.kind == KIND_A:
            w.final_flags = self.rng.choice([0, 0, 0, FLAG_MISMATCH, FLAG_OVERFLOW])
            w.cross_lo = self.crossing(w.exp.d) if w.k else 0
            w.cross_hi = self.crossing(w.exp.d)

            def handoff(w=w):
                if w.lo_target is not None:
                    slot = self.handoff[w.lo_target]
                    slot.update(hi_ok=1, art_hi=w.cross_lo,
                                carry=slot["carry"] | w.final_flags)
                if w.hi_target is not None:
                    slot = self.handoff[w.hi_target]
                    slot.update(lo_ok=1, art_lo=w.cross_hi,
                                carry=slot["carry"] | w.final_flags)
            self.handoff_next.append(handoff)

    def crossing(self, d):
        """A few crossing corrections on plaquettes of a distance-d layer."""
        half = (self.d_max + 1) // 2
        mask = 0
        for _ in range(self.rng.choice([0, 0, 1, 1, 2, 3])):
            mask |= 1 << (self.rng.randint(0, d) * half + self.rng.randint(0, (d - 1) // 2))
        return mask

    def on_release(self):
        dut = self.dut
        b = int(dut.rel_basis_o.value)
        first = int(dut.rel_first_o.value)
        count = int(dut.rel_count_o.value)
        self.releases.append((self.now, b, first, count))
        for i in range(count):
            slot = (first + i) % self.ring
            self.covers[b][slot] -= 1
            if self.covers[b][slot] < 0:
                self.error(f"slot {slot} basis {b} released below zero")

    def check_deadline_aborts(self):
        for e, eng in enumerate(self.eng):
            if eng["state"] == "busy" and not eng["aborted"] and eng["window"] is not None:
                w = eng["window"]
                if signed32(self.now - w.deadline) >= 1:
                    self.error(f"engine {e} still running {w.name()} past its deadline")

    # -------------------------------------------------------------------------
    # end of test checks
    # -------------------------------------------------------------------------

    def check_all(self, drained=True):
        self.tag_epochs()
        for exp in self.experiments:
            if exp.end is None and drained:
                continue
            self.check_epochs(exp)
            windows, epochs = exp.build()
            for w in windows:
                if w.finals != 1:
                    self.error(f"{w.name()} has {w.finals} final results")
                if w.epoch is not None and "rel" in epochs[w.epoch]:
                    pass
            # handoff targets
            for w in windows:
                if w.kind != KIND_A or w.win is None:
                    continue
                for target, attr in ((w.lo_target, "lo"), (w.hi_target, "hi")):
                    if target is None:
                        continue
                    b = [x for x in windows if x.kind != KIND_A and x.basis == w.basis and
                         (x.lo_neighbour is w if attr == "hi" else x.hi_neighbour is w)]
                    if b and b[0].win is not None and b[0].win != target:
                        self.error(f"{w.name()} {attr} target {target} != {b[0].win}")
        if drained:
            for b in (0, 1):
                if any(self.covers[b]):
                    self.error(f"basis {b} ring covers left: {self.covers[b]}")
        if self.errors:
            raise AssertionError("\n".join(self.errors[:20]))


# =============================================================================
# Harness
# =============================================================================


async def start(dut, seed, engine_time=None):
    bench = Bench(dut, seed, engine_time)
    dut.rst_ni.value = 0
    idle_inputs(dut)
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    await reset(bench)
    return bench


async def reset(bench, cycles=3):
    dut = bench.dut
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    idle_inputs(dut)
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    bench.reset_models()
    await ReadOnly()
    bench.cycle_base = int(dut.cycle_o.value)


def idle_inputs(dut):
    for name in ("evt_valid_i", "evt_kind_i", "evt_first_i", "evt_round_i",
                 "evt_slot_i", "evt_stamp_i", "evt_count_x_i", "evt_count_z_i",
                 "xcfg_d_i", "xcfg_c_i", "xcfg_u_i", "xcfg_latency_i",
                 "xcfg_budget_i", "xcfg_init_basis_i", "xcfg_readout_basis_i",
                 "xcfg_graph_i", "xcfg_bank_i",
                 "rd_req_ready_i", "slab_busy_i", "rel_free_i", "rel_free_id_i", "idle_i",
                 "ready_i", "result_valid_i", "final_valid_i", "final_win_i",
                 "requeue_valid_i", "requeue_win_i",
                 "retired_i", "partners_i", "lo_ok_i", "hi_ok_i", "art_lo_i", "art_hi_i",
                 "carry_i", "eng_en_i"):
        getattr(dut, name).value = 0


async def step(bench, cycles=1, hook=None):
    for _ in range(cycles):
        await FallingEdge(bench.dut.clk_i)
        bench.tick += 1
        bench.now = (bench.cycle_base + bench.tick) & MASK32
        if hook:
            hook(bench)
        bench.drive()
        await ReadOnly()
        bench.sample()


async def run_until_idle(bench, limit=60000, hook=None):
    """Run until every event is sent and every window has its final."""
    for _ in range(limit // 100):
        await step(bench, 100, hook)
        busy = (bench.events or bench.checker or bench.finals or bench.requeues
                or bench.pending_relaunch)
        open_windows = False
        for exp in bench.experiments:
            if exp.end is None:
                continue
            windows, _ = exp.build()
            if any(w.finals == 0 for w in windows):
                open_windows = True
        if not busy and not open_windows:
            await step(bench, 40, hook)
            return
    bench.error("bench did not drain")


def partners(bench, epoch_windows):
    """Partner sets per engine over the dispatches of the given windows."""
    met = {e: set() for e in range(bench.engines)}
    for _, w, copies in bench.dispatch_log:
        if w not in epoch_windows:
            continue
        engines = [e for e in range(bench.engines) if (copies >> e) & 1]
        for e in engines:
            met[e].update(x for x in engines if x != e)
    return met


def no_not_decoded(bench):
    for _, w in bench.not_decoded:
        bench.error(f"{w.name()} released not decoded")


# =============================================================================
# Tests
# =============================================================================


@cocotb.test()
async def test_d3_end_to_end(dut):
    """d = 3 experiment: windows, descriptors, epochs and ring releases."""
    bench = await start(dut, 11)
    exp = bench.experiment(3)
    period, _, _ = scaled(3)
    at = bench.add_rounds(exp, 22, period)
    bench.add_end(exp, "closing", at)
    await run_until_idle(bench)
    no_not_decoded(bench)
    windows, epochs = exp.build()
    assert len(epochs) == 22 // exp.p + 1
    bench.check_all()


@cocotb.test()
async def test_closing_after_a_close(dut):
    """Closing packet right after an A close: F waits for A_k."""
    bench = await start(dut, 12, engine_time=lambda w, e: 150 if w.kind == KIND_A else 40)
    exp = bench.experiment(3)
    period, _, _ = scaled(3)
    at = bench.add_rounds(exp, 2 * exp.p, period)
    bench.add_end(exp, "closing", at - period + 4)
    await run_until_idle(bench)
    windows, _ = exp.build()
    for f in (w for w in windows if w.kind == KIND_F):
        a = f.lo_neighbour
        a_final = max(c for c, x in bench.final_log if x is a)
        f_launch = f.launches[0][0]
        if signed32(f_launch - a_final) <= 0:
            bench.error(f"{f.name()} launched before {a.name()} was final")
    no_not_decoded(bench)
    bench.check_all()


@cocotb.test()
async def test_late_closing_takeover(dut):
    """B_k pending long before the closing: F takes it over, ring empties."""
    bench = await start(dut, 13)
    period, _, _ = scaled(3)
    for c, u in ((3, 3), (2, 1), (1, 2), (1, 1)):
        exp = bench.experiment(3, c=c, u=u)
        at = bench.add_rounds(exp, 2 * exp.p + c + 1, period)
        bench.add_end(exp, "closing", at + 1500)
        await run_until_idle(bench)
    no_not_decoded(bench)
    bench.check_all()


@cocotb.test()
async def test_abort(dut):
    """Aborts mid-period, right after an A close and before A_0."""
    bench = await start(dut, 14)
    period, _, _ = scaled(3)
    for rounds, gap in ((9, 40), (12, 2), (4, 60)):
        exp = bench.experiment(3, readout_basis=1, init_basis=1)
        at = bench.add_rounds(exp, rounds, period)
        bench.add_end(exp, "abort", at - period + gap)
        await run_until_idle(bench)
    no_not_decoded(bench)
    bench.check_all()


@cocotb.test()
async def test_back_to_back(dut):
    """Two experiments back to back at different d and L."""
    bench = await start(dut, 15)
    first = bench.experiment(3)
    period3, _, _ = scaled(3)
    at = bench.add_rounds(first, 15, period3)
    bench.add_end(first, "closing", at)
    second = bench.experiment(5, c=5, u=3, readout_basis=1)
    period5, _, _ = scaled(5)
    at = bench.add_rounds(second, 20, period5, start=at + 6)
    bench.add_end(second, "closing", at)
    await run_until_idle(bench)
    no_not_decoded(bench)
    bench.check_all()


@cocotb.test()
async def test_pairing(dut):
    """Repeated A/B pattern: every engine meets two partners in two epochs."""
    bench = await start(dut, 16, engine_time=lambda w, e: 60 if w.kind == KIND_A else 50)
    exp = bench.experiment(3)
    period, _, _ = scaled(3)
    at = bench.add_rounds(exp, 8 * exp.p, period)
    bench.add_end(exp, "closing", at)
    await run_until_idle(bench)
    no_not_decoded(bench)
    windows, epochs = exp.build()
    share = {2: 1, 3: None, 4: 2}.get(bench.engines)
    for tick, w, copies in bench.dispatch_log:
        if w.kind == KIND_A and share and popcount(copies) != share:
            bench.error(f"{w.name()} ran on {popcount(copies)} copies")
    if bench.engines >= 3:
        for k in range(len(epochs) - 2):
            group = [w for w in windows if w.epoch in (k, k + 1)]
            met = partners(bench, group)
            for e, others in met.items():
                if len(others) < 2:
                    bench.error(f"engine {e} met {sorted(others)} in epochs {k}, {k + 1}")
    bench.check_all()


@cocotb.test()
async def test_pairing_strike(dut):
    """Engines 1 and 2 carry a partner strike against each other: no window
    of two copies runs on both while all four engines are free."""
    if int(dut.NumEngines.value) != 4:
        return
    bench = await start(dut, 16, engine_time=lambda w, e: 60 if w.kind == KIND_A else 50)
    bench.partner_strikes = (1 << 2) << 4 | (1 << 1) << 8
    exp = bench.experiment(3)
    period, _, _ = scaled(3)
    at = bench.add_rounds(exp, 8 * exp.p, period)
    bench.add_end(exp, "closing", at)
    await run_until_idle(bench)
    no_not_decoded(bench)
    struck = (1 << 1) | (1 << 2)
    pairs = [w for _, w, copies in bench.dispatch_log if copies == struck]
    if pairs:
        bench.error(f"engines 1 and 2 paired in {[w.name() for w in pairs]}")
    windows, _ = exp.build()
    met = partners(bench, windows)
    if met[1] != {0, 3} or met[2] != {0, 3}:
        bench.error(f"partners met {met}")
    bench.check_all()


def disable_engines(bench, first, last, enabled):
    """Hook that clears the engine enables from tick first to tick last."""
    full = (1 << bench.engines) - 1

    def hook(bench):
        bench.eng_en = 0 if first <= bench.tick < last else enabled(bench) & full
    return hook


@cocotb.test()
async def test_pick_order(dut):
    """Ready windows are taken in deadline order, X before Z on equal
    deadlines. Engines are disabled while A_0 of a first experiment with a
    long L closes, the experiment is aborted, and A_0 of a second
    experiment with the scaled L closes. The later windows have the
    earlier deadlines, and on the four-engine build the deadlines lie on
    both sides of the 22-bit wrap of the cycle counter."""
    if int(dut.NumEngines.value) != 4:
        return
    bench = await start(dut, 25, engine_time=lambda w, e: 40)
    period, _, _ = scaled(3)
    first = bench.experiment(3, latency=20000)
    second = bench.experiment(3)
    at = bench.add_rounds(first, first.p, period)
    bench.add_end(first, "abort", at)
    second_start = at + period
    at = bench.add_rounds(second, second.p, period, start=second_start)
    bench.add_end(second, "closing", at)
    close = second_start + (second.p - 1) * period
    await run_until_idle(bench, hook=disable_engines(
        bench, 600, close + 150, lambda b: (1 << b.engines) - 1))
    no_not_decoded(bench)
    order = [w for _, w, _ in bench.dispatch_log if w.kind == KIND_A]
    names = [w.name() for w in order]
    want = sorted(order, key=lambda w: (signed32(w.deadline - bench.cycle_base),
                                        w.basis))
    dut._log.info(f"A dispatch order {names}, deadlines "
                  f"{[hex(w.deadline) for w in order]}")
    if order != want:
        bench.error(f"A windows dispatched as {names}, deadline order "
                    f"{[w.name() for w in want]}")
    bench.check_all()


@cocotb.test()
async def test_lone_clean(dut):
    """Four engines, engine 0 with a partner strike against engine 1, which
    stays disabled. Three windows become ready together while engines 0, 2
    and 3 are idle, so each takes one copy. The two earliest go to engines
    2 and 3, and only the last, with no clean engine left, runs on
    engine 0."""
    if int(dut.NumEngines.value) != 4:
        return
    bench = await start(dut, 26, engine_time=lambda w, e: 40)
    bench.partner_strikes = (1 << 1) << 0 | (1 << 0) << 4
    period, _, _ = scaled(3)
    first = bench.experiment(3, latency=20000)
    second = bench.experiment(3)
    at = bench.add_rounds(first, first.p, period)
    bench.add_end(first, "abort", at)
    second_start = at + period
    at = bench.add_rounds(second, second.p, period, start=second_start)
    bench.add_end(second, "closing", at)
    close = second_start + (second.p - 1) * period
    released = {}

    def enabled(bench):
        released.setdefault("tick", bench.tick)
        return 0b1101

    await run_until_idle(bench, hook=disable_engines(bench, 600, close + 150, enabled))
    no_not_decoded(bench)
    picks = [(c, w, copies) for c, w, copies in bench.dispatch_log
             if w.kind == KIND_A and signed32(c - bench.cycle_base) > close]
    dut._log.info(f"picks {[(w.name(), bin(copies)) for _, w, copies in picks]}")
    if len(picks) < 3:
        bench.error(f"only {len(picks)} A windows dispatched after the enable")
    else:
        lone_struck = [w.name() for _, w, copies in picks[:2] if copies & 1]
        if lone_struck:
            bench.error(f"{lone_struck} ran on the struck engine 0 while "
                        "engines 2 and 3 were idle")
    bench.check_all()


@cocotb.test()
async def test_pairing_standing_strike(dut):
    """Engines 1 and 2 keep the partner strike of one old mismatch, as the
    checker keeps it until a retirement or a core reset. Every engine must
    still meet two different partners within any two consecutive epochs,
    so that a new fault in any engine meets a second partner."""
    if int(dut.NumEngines.value) != 4:
        return
    bench = await start(dut, 16, engine_time=lambda w, e: 60 if w.kind == KIND_A else 50)
    bench.partner_strikes = (1 << 2) << 4 | (1 << 1) << 8
    exp = bench.experiment(3)
    period, _, _ = scaled(3)
    at = bench.add_rounds(exp, 8 * exp.p, period)
    bench.add_end(exp, "closing", at)
    await run_until_idle(bench)
    no_not_decoded(bench)
    windows, epochs = exp.build()
    for k in range(len(epochs) - 2):
        group = [w for w in windows if w.epoch in (k, k + 1)]
        met = partners(bench, group)
        for e, others in met.items():
            if len(others) < 2:
                bench.error(f"engine {e} met {sorted(others)} in epochs {k}, {k + 1}")
    bench.check_all()


@cocotb.test()
async def test_dispatch_margin(dut):
    """Engines come back when A_0 X has `margin` cycles left before its
    latest dispatch cycle (deadline less need), and the scheduler sees the
    enable a cycle later. A_0 X must be dispatched when that later room is
    at least PickLatency and released not decoded when it is less, at every
    margin of the sweep."""
    if int(dut.NumEngines.value) != 4:
        return
    outcome = {}
    bench = await start(dut, 29, engine_time=lambda w, e: 40)
    for margin in range(PICK_LATENCY - 4, PICK_LATENCY + 19):
        await reset(bench)
        bench.engine_time = lambda w, e: 40
        exp = bench.experiment(3)
        period, _, _ = scaled(3)
        at = bench.add_rounds(exp, exp.p, period)
        bench.add_end(exp, "closing", at + 2000)
        state = {}

        def hook(bench, exp=exp, state=state, margin=margin):
            if "on" not in state and len(exp.rounds) == exp.p:
                windows, _ = exp.build()
                a0x = [w for w in windows if w.kind == KIND_A and w.basis == 0][0]
                state["on"] = (a0x.deadline - a0x.need() - margin) & MASK32
                state["window"] = a0x
            on = "on" in state and signed32(bench.now - state["on"]) >= 0
            bench.eng_en = (1 << bench.engines) - 1 if on or bench.tick < 50 else 0

        await run_until_idle(bench, hook=hook)
        w = state["window"]
        outcome[margin] = bool(w.launches and w.launches[0][1])
    dut._log.info("A_0 X decoded by margin: " +
                  " ".join(f"{m}:{int(v)}" for m, v in outcome.items()))
    wrong = [m for m, decoded in outcome.items() if decoded != (m - 1 >= PICK_LATENCY)]
    assert not wrong, (f"A_0 X dispatched other than exactly for margins of "
                       f"{PICK_LATENCY + 1} or more, at margins {wrong}")


@cocotb.test()
async def test_share_hopeless(dut):
    """BUDGET 180, A_0 X with no defects and A_0 Z with more than BUDGET
    allows. Z is released not decoded at once, so X is the lone ready
    window and takes three of four idle engines for a majority, or both of
    two."""
    bench = await start(dut, 30, engine_time=lambda w, e: 40)
    want = min(3, bench.engines)
    bench.counts = lambda d, heavy=False: [0, 4]
    exp = bench.experiment(3, budget=180)
    period, _, _ = scaled(3)
    at = bench.add_rounds(exp, exp.p, period)
    bench.add_end(exp, "closing", at)
    await run_until_idle(bench)
    windows, _ = exp.build()
    a0 = {w.basis: w for w in windows if w.kind == KIND_A}
    if a0[1].need() <= exp.budget or a0[0].need() > exp.budget:
        bench.error(f"stimulus: needs {a0[0].need()} and {a0[1].need()}")
    copies = [popcount(c) for _, w, c in bench.dispatch_log if w is a0[0]]
    dut._log.info(f"{a0[0].name()} copies {copies}, {a0[1].name()} launches "
                  f"{a0[1].launches}")
    if copies != [want]:
        bench.error(f"{a0[0].name()} ran on {copies} copies, expected {want}")
    bench.check_all()


@cocotb.test()
async def test_share_scrubbing(dut):
    """Light windows on four engines that scrub for 60 to 90 cycles after
    each result: every window runs on two or more engines, because a window
    waits for engines that are about to be idle rather than run alone or
    withdraw another window's copy."""
    bench = await start(dut, 23)
    scrub = random.Random(230)
    bench.scrub_time = lambda: scrub.randint(60, 90)
    bench.rd_ready_prob = 1.0
    period, _, _ = scaled(3)
    # A_k X and Z finish in either order, or together
    a_times = [(150, 60), (60, 150), (100, 60), (60, 100), (80, 80)]
    # second experiment: short rounds, and the B copies run until just
    # before the next close, so the A windows find every engine scrubbing
    short = 100
    epochs = 6
    first = bench.experiment(3)
    second = bench.experiment(3)
    start_tick = {}

    def engine_time(w, e):
        if w.kind == KIND_A:
            return a_times[w.k % len(a_times)][w.basis]
        # B_k runs between the closes of A_(k+1) and A_(k+2)
        if w.exp is first or w.kind == KIND_F or w.k + 2 >= epochs:
            return 50
        close = start_tick[second] + ((w.k + 3) * second.p - 1) * short
        return max(50, close - bench.tick - 30)

    bench.engine_time = engine_time
    start_tick[first] = bench.tick + 4
    # each closing packet comes late enough that the F windows do not meet
    # B_4 in the pool
    at = bench.add_rounds(first, epochs * first.p, period, start=start_tick[first])
    bench.add_end(first, "closing", at + 400)
    start_tick[second] = at + 400 + period
    at = bench.add_rounds(second, epochs * second.p, short, start=start_tick[second])
    bench.add_end(second, "closing", at + 400)
    await run_until_idle(bench)
    no_not_decoded(bench)
    if bench.preempted or bench.drops:
        bench.error(f"copies withdrawn: {len(bench.drops)}")
    for exp in (first, second):
        windows, _ = exp.build()
        for w in windows:
            copies = [popcount(c) for _, x, c in bench.dispatch_log if x is w]
            if len(copies) != 1 or copies[0] < 2:
                bench.error(f"{w.name()} dispatched on {copies} engines, "
                            "expected two or three")
    bench.check_all()


@cocotb.test()
async def test_late_dispatch(dut):
    """Engines disabled past an A deadline: the windows go out not decoded."""
    bench = await start(dut, 17)
    exp = bench.experiment(3)
    period, _, _ = scaled(3)
    at = bench.add_rounds(exp, 3 * exp.p, period)
    bench.add_end(exp, "closing", at)
    close_tick = {}

    def hook(bench):
        windows, _ = exp.build()
        if len(exp.rounds) == 2 * exp.p and "t" not in close_tick:
            close_tick["t"] = bench.tick
        if "t" in close_tick:
            bench.eng_en = 0 if bench.tick - close_tick["t"] < 700 else (1 << bench.engines) - 1

    await run_until_idle(bench, hook=hook)
    late = [w for _, w in bench.not_decoded]
    assert any(w.kind == KIND_A and w.k == 1 for w in late), "A_1 not released not decoded"
    for c, w, copies in bench.dispatch_log:
        pass
    bench.check_all()


@cocotb.test()
async def test_preemption(dut):
    """A ready window with no idle engine preempts the newest extra copy."""
    bench = await start(dut, 18, engine_time=lambda w, e: 150 if w.kind == KIND_B else
                        (20 if w.basis else 40))
    bench.final_delay = lambda w: 60 if (w.kind == KIND_A and w.basis == 1) else 2
    bench.rd_ready_prob = 1.0
    exp = bench.experiment(3)
    # rounds closer than the scaled period so that B copies still run when
    # the next A windows become ready
    period = 160
    at = bench.add_rounds(exp, 3 * exp.p, period)
    bench.add_end(exp, "closing", at)
    await run_until_idle(bench)
    no_not_decoded(bench)
    assert bench.preempted, "no copy was preempted"
    bench.check_all()


@cocotb.test()
async def test_deadline_abort(dut):
    """A hung copy is aborted in its deadline cycle and the window is final."""
    bench = await start(dut, 19)
    bench.hang_next = {0}
    exp = bench.experiment(3)
    period, _, _ = scaled(3)
    at = bench.add_rounds(exp, 2 * exp.p, period)
    bench.add_end(exp, "closing", at)
    await run_until_idle(bench)
    drops = {(c, e) for c, e, _ in bench.drops}
    hung = [(c, w) for c, e, w in bench.aborts if e == 0 and (c, e) not in drops]
    assert hung, "no deadline abort"
    for c, w in hung:
        if c != w.deadline:
            bench.error(f"abort of {w.name()} at {c:#x}, deadline {w.deadline:#x}")
    bench.check_all()


@cocotb.test()
async def test_retire_in_flight(dut):
    """An engine retired with two windows in flight: drop, requeue, relaunch."""
    times = {0: None, 1: 20, 2: 190, 3: 190}
    bench = await start(dut, 20, engine_time=lambda w, e: times.get(e) or 190)
    bench.hang_next = {0}
    exp = bench.experiment(3, c=1, u=1)
    period, _, _ = scaled(3)
    at = bench.add_rounds(exp, 10, period)
    bench.add_end(exp, "closing", at)
    state = {}

    def hook(bench):
        eng = bench.eng[1]
        if "retired" in state or eng["state"] != "busy":
            return
        running = eng["window"]
        rec = bench.checker.get(eng["win"])
        others = [x for x in bench.checker.values() if 1 in x["results"] and
                  x["window"] is not running]
        if others and rec is not None and rec["copies"] == {1}:
            state["retired"] = bench.tick
            state["window"] = running
            bench.retired |= 2

    await run_until_idle(bench, hook=hook)
    assert "retired" in state, "engine 1 never had two windows in flight"
    assert any(e == 1 for _, e, _ in bench.drops), "running copy not withdrawn"
    w = state["window"]
    for c, x, copies in bench.dispatch_log:
        if (copies >> 1) & 1 and c > bench.drops[0][0]:
            bench.error(f"retired engine dispatched {x.name()}")
    assert len(w.launches) == 2 and w.launches[1][1] != 0, f"{w.name()} not relaunched"
    bench.check_all()


@cocotb.test()
async def test_checker_requeue(dut):
    """Windows that the checker sends back after their copies delivered, as it
    does when the engine of a window's only copy is retired between the
    result and the verdict. Each goes back to the queue with its original
    deadline and runs again on a free engine. One window is sent back after
    every run, so it runs until no dispatch fits before its deadline and is
    then released not decoded."""
    bench = await start(dut, 24)
    exp = bench.experiment(3)
    period, _, _ = scaled(3)
    at = bench.add_rounds(exp, 4 * exp.p, period)
    bench.add_end(exp, "closing", at)

    def once(w):
        return (w.kind, w.k, w.basis) in ((KIND_A, 1, 0), (KIND_B, 0, 1))

    def always(w):
        return (w.kind, w.k, w.basis) == (KIND_A, 2, 1)

    engine_time = bench.engine_time
    bench.engine_time = lambda w, e: 150 if always(w) else engine_time(w, e)
    bench.strand = lambda w: always(w) or (once(w) and len(w.launches) == 1)
    await run_until_idle(bench)
    sent_back = {w for _, w in bench.requeue_log}
    assert len(sent_back) == 3, f"windows sent back: {[w.name() for w in sent_back]}"
    for w in sent_back:
        times = [c for c, x in bench.requeue_log if x is w]
        dut._log.info(f"{w.name()} sent back at {[hex(c) for c in times]}, "
                      f"launches {w.launches}")
        if len(w.launches) != len(times) + 1:
            bench.error(f"{w.name()} launches {w.launches} after requeues {times}")
            continue
        for c, (launched, _) in zip(times, w.launches[1:]):
            if signed32(launched - c) <= 0:
                bench.error(f"{w.name()} launched at {launched:#x} before its "
                            f"requeue at {c:#x}")
        decoded = [copies != 0 for _, copies in w.launches]
        if once(w) and not all(decoded):
            bench.error(f"{w.name()} released not decoded after its requeue")
        if always(w) and (decoded[-1] or not all(decoded[:-1]) or len(times) < 2):
            bench.error(f"{w.name()} launches {w.launches}")
    bench.check_all()


@cocotb.test()
async def test_retire_at_dispatch(dut):
    """An engine retired in the cycle of its dispatch is withdrawn next cycle,
    and the window it ran alone is relaunched."""
    bench = await start(dut, 23)
    # three engines, so that some windows run alone
    bench.eng_en = 0b0111
    exp = bench.experiment(3)
    period, _, _ = scaled(3)
    at = bench.add_rounds(exp, 10, period)
    bench.add_end(exp, "closing", at)
    state = {}

    def hook(bench):
        # the dispatch comes from registers, so it is known before the drive
        dispatch = int(bench.dut.dispatch_valid_o.value)
        if "now" in state or not dispatch or dispatch & (dispatch - 1):
            return
        engine = dispatch.bit_length() - 1
        state.update(now=bench.now, engine=engine)
        bench.retired |= 1 << engine

    await run_until_idle(bench, hook=hook)
    assert "now" in state, "no dispatch seen"
    engine = state["engine"]
    drops = [c for c, e, _ in bench.drops if e == engine]
    assert drops and drops[0] == (state["now"] + 1) & MASK32, \
        f"engine {engine} dispatched at {state['now']:#x}, drops {drops}"
    for c, w, copies in bench.dispatch_log:
        if (copies >> engine) & 1 and signed32(c - state["now"]) > 0:
            bench.error(f"retired engine dispatched {w.name()}")
        if c == state["now"]:
            dut._log.info(f"{w.name()} dispatched to {copies:#x} as engine {engine} "
                          f"retired, launches {w.launches}")
            if len(w.launches) != 2 or w.launches[1][1] == 0:
                bench.error(f"{w.name()} not relaunched: {w.launches}")
    bench.check_all()


@cocotb.test()
@cocotb.parametrize(delay=[1, 2, 3])
async def test_retire_after_dispatch(dut, delay):
    """An engine retired `delay` cycles after the dispatch of a window it
    runs alone is withdrawn in the next cycle, is never dispatched again,
    and the window is relaunched."""
    bench = await start(dut, 23)
    bench.eng_en = 0b0111
    exp = bench.experiment(3)
    period, _, _ = scaled(3)
    at = bench.add_rounds(exp, 10, period)
    bench.add_end(exp, "closing", at)
    state = {}

    def hook(bench):
        if "retired" in state:
            return
        if "now" in state:
            if signed32(bench.now - state["now"]) == delay:
                state["retired"] = bench.now
                bench.retired |= 1 << state["engine"]
            return
        dispatch = int(bench.dut.dispatch_valid_o.value)
        if not dispatch or dispatch & (dispatch - 1):
            return
        state.update(now=bench.now, engine=dispatch.bit_length() - 1)

    await run_until_idle(bench, hook=hook)
    assert "retired" in state, "no dispatch seen"
    engine = state["engine"]
    drops = [c for c, e, _ in bench.drops if e == engine]
    assert drops and drops[0] == (state["retired"] + 1) & MASK32, \
        f"engine {engine} retired at {state['retired']:#x}, drops {drops}"
    for c, w, copies in bench.dispatch_log:
        if (copies >> engine) & 1 and signed32(c - state["retired"]) > 0:
            bench.error(f"retired engine dispatched {w.name()}")
        if c == state["now"] and (len(w.launches) != 2 or w.launches[1][1] == 0):
            bench.error(f"{w.name()} not relaunched: {w.launches}")
    bench.check_all()


@cocotb.test()
async def test_core_reset(dut):
    """Core reset in mid-traffic, then a clean experiment."""
    bench = await start(dut, 21)
    exp = bench.experiment(3)
    period, _, _ = scaled(3)
    bench.add_rounds(exp, 14, period)
    await step(bench, 14 * period - 77)
    await reset(bench, 5)
    exp = bench.experiment(3, c=2, u=3)
    at = bench.add_rounds(exp, 16, period)
    bench.add_end(exp, "closing", at)
    await run_until_idle(bench)
    no_not_decoded(bench)
    bench.check_all()


@cocotb.test()
async def test_random(dut):
    """Random experiments, engine times, enables and back-pressure."""
    bench = await start(dut, 22)
    rng = random.Random(220)
    bench.engine_time = lambda w, e: rng.choice([20, 60, 120, 400])
    bench.final_delay = lambda w: rng.randint(1, 30)
    bench.rd_ready_prob = 0.5
    full = (1 << bench.engines) - 1

    def hook(bench):
        if rng.random() < 0.002:
            bench.eng_en = rng.randint(1, full)
        if rng.random() < 0.001:
            bench.hang_next.add(rng.randrange(bench.engines))

    for n in range(6):
        d = rng.choice([3, 5])
        period, latency, budget = scaled(d)
        c, u = rng.randint(1, d), rng.randint(1, d)
        exp = bench.experiment(d, c=c, u=u, init_basis=rng.randint(0, 1),
                               readout_basis=rng.randint(0, 1))
        rounds = rng.randint(1, 4 * exp.p)
        at = bench.add_rounds(exp, rounds, period)
        kind = rng.choice(["closing", "abort"]) if rounds > 1 else "closing"
        bench.add_end(exp, kind, at + rng.choice([-period + 3, 0, 400]))
    await run_until_idle(bench, limit=120000, hook=hook)
    dut._log.info(f"launches {bench.launch_count} not decoded {len(bench.not_decoded)} "
                  f"drops {len(bench.drops)} preempted {len(bench.preempted)} "
                  f"aborts {len(bench.aborts)} releases {len(bench.releases)}")
    bench.check_all()


@cocotb.test()
async def test_preempt_struck(dut):
    """Engine 0 carries a partner strike against engine 1, which stays
    disabled. A_0 X of a first experiment runs on engine 0 and a clean
    engine, A_0 Z on the third engine, all three for a long time. A_0 of a
    second experiment with a short L then finds no idle engine and
    withdraws an extra copy. The withdrawal must not leave A_0 X with its
    only copy on the struck engine, whose result would then go out
    unchecked, as a window of one copy avoids a struck engine at the
    pick."""
    if int(dut.NumEngines.value) != 4:
        return
    bench = await start(dut, 28)
    bench.partner_strikes = (1 << 1) << 0 | (1 << 0) << 4
    bench.eng_en = 0b1101
    period, _, _ = scaled(3)
    first = bench.experiment(3, latency=20000, budget=5000)
    second = bench.experiment(3)
    bench.engine_time = lambda w, e: 2500 if w.exp is first and w.kind == KIND_A else 40
    at = bench.add_rounds(first, first.p, period)
    bench.add_end(first, "abort", at)
    at = bench.add_rounds(second, second.p, period, start=at + period)
    bench.add_end(second, "closing", at)
    await run_until_idle(bench)
    windows, _ = first.build()
    a0x = [w for w in windows if w.kind == KIND_A and w.basis == 0][0]
    dispatched = [copies for _, w, copies in bench.dispatch_log if w is a0x]
    dropped = [e for _, e, win in bench.drops if win == a0x.win]
    dut._log.info(f"{a0x.name()} dispatched on {[bin(c) for c in dispatched]}, "
                  f"copies withdrawn {dropped}, preempted "
                  f"{[(hex(c), w.name()) for c, w in bench.preempted]}")
    if not bench.preempted:
        bench.error("stimulus: no copy was withdrawn")
    for copies in dispatched:
        kept = copies & ~sum(1 << e for e in dropped)
        if kept == 1 and copies != 1:
            bench.error(f"{a0x.name()} left to run on the struck engine 0 alone, "
                        f"its copies on {bin(copies & ~1)} withdrawn")
    bench.check_all()


@cocotb.test()
async def test_random_strikes(dut):
    """Random experiments at different L and BUDGET, with partner strikes
    that change at random, engines disabled and enabled again, and
    retirements while windows run."""
    seed = int(os.environ.get("SBQ_SCHED_SEED", "27"))
    bench = await start(dut, seed)
    rng = random.Random(seed * 10)
    bench.engine_time = lambda w, e: rng.choice([20, 60, 120, 300])
    bench.final_delay = lambda w: rng.randint(1, 12)
    bench.rd_ready_prob = 0.6
    n = bench.engines
    full = (1 << n) - 1
    state = dict(retired=0)

    def strikes():
        words = [0] * n
        for _ in range(rng.randint(0, 2)):
            a, b = rng.sample(range(n), 2)
            words[a] |= 1 << b
            words[b] |= 1 << a
        value = 0
        for e, word in enumerate(words):
            value |= word << (e * n)
        return value

    def hook(bench):
        if rng.random() < 0.003:
            bench.partner_strikes = strikes()
        if rng.random() < 0.002:
            bench.eng_en = rng.randint(1, full)
        live = full & ~state["retired"]
        if n > 2 and rng.random() < 0.0005 and bin(live).count("1") > 2:
            busy = [e for e in range(n) if (live >> e) & 1 and
                    bench.eng[e]["state"] == "busy"]
            if busy:
                state["retired"] |= 1 << rng.choice(busy)
                bench.retired = state["retired"]
        if bench.eng_en & ~state["retired"] == 0:
            bench.eng_en = live

    for _ in range(8):
        d = rng.choice([3, 5])
        period, latency, budget = scaled(d)
        budget = rng.choice([budget, 128, 600])
        latency = max(2 * budget + TAIL, rng.choice([latency, 2000, 6000]))
        c, u = rng.randint(1, d), rng.randint(1, d)
        exp = bench.experiment(d, c=c, u=u, latency=latency, budget=budget,
                               init_basis=rng.randint(0, 1),
                               readout_basis=rng.randint(0, 1))
        rounds = rng.randint(1, 4 * exp.p)
        at = bench.add_rounds(exp, rounds, period)
        kind = rng.choice(["closing", "abort"]) if rounds > 1 else "closing"
        bench.add_end(exp, kind, at + rng.choice([-period + 3, 0, 400]))
    await run_until_idle(bench, limit=200000, hook=hook)
    dut._log.info(f"launches {bench.launch_count} not decoded {len(bench.not_decoded)} "
                  f"drops {len(bench.drops)} preempted {len(bench.preempted)} "
                  f"retired {state['retired']:#x}")
    bench.check_all()


@cocotb.test()
async def test_restart_during_qualify(dut):
    """A_0 X of a first experiment waits with every engine disabled, so
    its picks start with no idle engine. The engines come back when its
    room to the latest dispatch cycle, as the scheduler sees it, is
    PickLatency or three cycles more, while A_0 of a second experiment
    closes a few cycles before or after that cycle and is qualified. The
    pick must start again as soon as an engine is idle, so A_0 X is
    dispatched at every offset of the close."""
    if int(dut.NumEngines.value) != 4:
        return
    outcome = {}
    bench = await start(dut, 31, engine_time=lambda w, e: 40)
    for margin in (PICK_LATENCY + 1, PICK_LATENCY + 4):
        for offset in range(-12, 5):
            await reset(bench)
            bench.engine_time = lambda w, e: 40
            bench.counts = lambda d, heavy=False: [0, 0]
            period, _, _ = scaled(3)
            first = bench.experiment(3)
            second = bench.experiment(3)
            at = bench.add_rounds(first, first.p, period)
            bench.add_end(first, "abort", at)
            state = {}

            def hook(bench, first=first, second=second, state=state,
                     margin=margin, offset=offset):
                if "on" not in state and len(first.rounds) == first.p:
                    windows, _ = first.build()
                    a0x = [w for w in windows if w.kind == KIND_A and w.basis == 0][0]
                    on = (a0x.deadline - a0x.need() - margin) & MASK32
                    state["on"] = on
                    state["window"] = a0x
                    close = bench.tick + signed32(on - bench.now) + offset
                    end = bench.add_rounds(second, second.p, 4,
                                           start=close - 4 * (second.p - 1))
                    bench.add_end(second, "closing", end)
                on = "on" in state and signed32(bench.now - state["on"]) >= 0
                bench.eng_en = (1 << bench.engines) - 1 if on or bench.tick < 50 else 0

            await run_until_idle(bench, hook=hook)
            w = state["window"]
            outcome[(margin, offset)] = bool(w.launches and w.launches[0][1])
            if bench.errors:
                break
    dut._log.info("A_0 X decoded by (margin, offset of the second close): " +
                  " ".join(f"{m},{o}:{int(v)}" for (m, o), v in outcome.items()))
    missed = [key for key, decoded in outcome.items() if not decoded]
    if missed:
        bench.error(f"A_0 X released not decoded with an engine idle and "
                    f"{PICK_LATENCY} or more cycles of room, at (margin, offset) "
                    f"{missed}")
    bench.check_all()


@cocotb.test()
async def test_ready_during_pick(dut):
    """The checker sends back A_0 X of a first experiment while every
    engine is idle, so a pick for it alone starts and takes three of the
    four engines. A_0 of a second experiment with a short L closes a few
    cycles before or after, so that its X window becomes ready while that
    pick or its issue is in flight, with `room` cycles to its latest
    dispatch cycle. A_0 X of the second experiment then has the earliest
    deadline and an idle engine, so it must be dispatched at every room of
    PickLatency or more, and released not decoded at every room below."""
    if int(dut.NumEngines.value) != 4:
        return
    outcome = {}
    bench = await start(dut, 35, engine_time=lambda w, e: 40)
    period, _, _ = scaled(3)
    for margin in range(PICK_LATENCY - 2, PICK_LATENCY + 11):
        for offset in range(-4, 9):
            await reset(bench)
            bench.engine_time = lambda w, e: 40
            bench.counts = lambda d, heavy=False: [0, 0]
            bench.rd_ready_prob = 1.0
            first = bench.experiment(3)
            need = NEED_BASE
            budget = need + 16
            # The qualify takes about six cycles from the close. The room
            # is measured at the first ready cycle, so this is only a guess.
            latency = TAIL + budget + need + margin + 6
            second = bench.experiment(3, latency=latency, budget=budget)
            at = bench.add_rounds(first, first.p, period)
            bench.add_end(first, "abort", at)

            def sent_back(w, first=first):
                return (w.exp is first and w.kind == KIND_A and w.basis == 0
                        and len(w.launches) == 1)

            bench.strand = sent_back
            bench.final_delay = lambda w: 300 if sent_back(w) else 2
            state = dict(history=[])

            def hook(bench, first=first, second=second, state=state,
                     offset=offset):
                if "requeue" not in state and bench.requeues:
                    requeue = bench.requeues[0][0]
                    state["requeue"] = requeue
                    close = requeue + offset
                    end = bench.add_rounds(second, second.p, 4,
                                           start=close - 4 * (second.p - 1))
                    bench.add_end(second, "closing", end)
                if "requeue" in state and abs(bench.tick - state["requeue"]) < 80:
                    mask = int(bench.dut.u_scheduler.ready_mask.value)
                    idle = sum(eng["state"] == "idle" for eng in bench.eng)
                    state["history"].append((bench.tick, bench.now, mask, idle))

            await run_until_idle(bench, hook=hook)
            windows, _ = first.build()
            w1 = [w for w in windows if w.kind == KIND_A and w.basis == 0][0]
            windows, _ = second.build()
            w2 = [w for w in windows if w.kind == KIND_A and w.basis == 0][0]
            history = state["history"]
            ready1 = [t for t, _, m, _ in history
                      if (m >> w1.win) & 1 and t > state["requeue"]]
            ready2 = [(t, now, idle) for t, now, m, idle in history
                      if w2.win is not None and (m >> w2.win) & 1]
            if not ready1 or not ready2 or len(w1.launches) < 2:
                bench.error(f"stimulus at margin {margin} offset {offset}: "
                            f"{w1.name()} launches {w1.launches}, "
                            f"{w2.name()} win {w2.win}")
                break
            tick2, now2, idle2 = ready2[0]
            room = signed32(w2.deadline - w2.need() - now2)
            decoded = bool(w2.launches and w2.launches[0][1])
            outcome[(room, tick2 - ready1[0])] = (decoded, idle2)
            if bench.errors:
                break
        if bench.errors:
            break
    dut._log.info("A_0 X of the second experiment decoded by (room, ready "
                  "offset to the first pick), with idle engines: " +
                  " ".join(f"{r},{o}:{int(v)}/{i}"
                           for (r, o), (v, i) in sorted(outcome.items())))
    wrong = [key for key, (decoded, idle) in sorted(outcome.items())
             if idle and decoded != (key[0] >= PICK_LATENCY)]
    if wrong:
        bench.error(f"second A_0 X dispatched other than exactly for a room "
                    f"of {PICK_LATENCY} or more, at (room, offset) {wrong}")
    bench.check_all()


@cocotb.test()
async def test_restart_retire(dut):
    """A_0 X of an experiment waits with every engine disabled, so its
    picks start with no idle engine. Engines 0 and 1 come back 30 cycles
    before its latest dispatch cycle and engine 0 is retired `delay`
    cycles later, at every delay up to a whole pick and issue. The
    restarted pick may take engine 0 before the retirement is seen, but no
    copy may start on it after. A_0 X gets exactly one final result, and
    its first launch has a copy, on engine 1 when engine 0 was retired in
    time. A copy on engine 0 is withdrawn, and A_0 X then runs again only
    if an engine is idle in time."""
    if int(dut.NumEngines.value) != 4:
        return
    outcome = {}
    bench = await start(dut, 33, engine_time=lambda w, e: 40)
    for delay in range(0, 12):
        await reset(bench)
        bench.engine_time = lambda w, e: 40
        bench.counts = lambda d, heavy=False: [0, 0]
        exp = bench.experiment(3)
        period, _, _ = scaled(3)
        at = bench.add_rounds(exp, exp.p, period)
        bench.add_end(exp, "closing", at + 2000)
        state = {}

        def hook(bench, exp=exp, state=state, delay=delay):
            if "on" not in state and len(exp.rounds) == exp.p:
                windows, _ = exp.build()
                a0x = [w for w in windows if w.kind == KIND_A and w.basis == 0][0]
                state["on"] = (a0x.deadline - a0x.need() - 30) & MASK32
                state["window"] = a0x
            on = "on" in state and signed32(bench.now - state["on"]) >= 0
            if on and signed32(bench.now - state["on"]) >= delay:
                bench.retired = 0b0001
            bench.eng_en = 0b0011 if on else (0b1111 if bench.tick < 50 else 0)

        await run_until_idle(bench, hook=hook)
        w = state["window"]
        outcome[delay] = [bin(c) for _, c in w.launches]
        if not w.launches or not w.launches[0][1]:
            bench.error(f"{w.name()} not dispatched with engine 1 idle, "
                        f"engine 0 retired {delay} cycles after the enable")
        if bench.errors:
            break
    dut._log.info("A_0 X launches by delay of the retirement: " +
                  " ".join(f"{d}:{v}" for d, v in outcome.items()))
    bench.check_all()


@cocotb.test()
async def test_preempt_all_struck(dut):
    """Every enabled engine carries a partner strike against engine 1,
    which stays disabled. A_0 X of a first experiment runs on two engines,
    A_0 Z on the third, all three for a long time, and A_0 of a second
    experiment finds no idle engine and withdraws an extra copy. With both
    copies of A_0 X struck, the copy taken last at the pick goes, and the
    primary is kept."""
    if int(dut.NumEngines.value) != 4:
        return
    bench = await start(dut, 32)
    strikes = 0
    for e in (0, 2, 3):
        strikes |= (1 << 1) << (4 * e) | (1 << e) << 4
    bench.partner_strikes = strikes
    bench.eng_en = 0b1101
    period, _, _ = scaled(3)
    first = bench.experiment(3, latency=20000, budget=5000)
    second = bench.experiment(3)
    bench.engine_time = lambda w, e: 2500 if w.exp is first and w.kind == KIND_A else 40
    at = bench.add_rounds(first, first.p, period)
    bench.add_end(first, "abort", at)
    at = bench.add_rounds(second, second.p, period, start=at + period)
    bench.add_end(second, "closing", at)
    await run_until_idle(bench)
    windows, _ = first.build()
    a0 = [w for w in windows if w.kind == KIND_A]
    for w in a0:
        copies = [c for _, x, c in bench.dispatch_log if x is w]
        dropped = [e for _, e, win in bench.drops if win == w.win]
        dut._log.info(f"{w.name()} dispatched on {[bin(c) for c in copies]}, "
                      f"withdrawn {dropped}")
    if not bench.preempted:
        bench.error("stimulus: no copy was withdrawn")
    bench.check_all()


async def run_slab_need(bench, d, graph):
    """A_0 X without defects and a budget equal to its need, A_0 Z with one
    defect more. Returns the experiment, its A_0 windows and the slab."""
    await reset(bench)
    bench.engine_time = lambda w, e: 40
    rounds = {"sent": 0}

    def counts(d, heavy=False):
        rounds["sent"] += 1
        return [0, 1 if rounds["sent"] == 1 else 0]

    bench.counts = counts
    slab = COST_SLAB[GRAPH_CIRCUIT] * (d + 1) * ((bench.d_max + 1) // 2)
    budget = NEED_BASE + slab
    exp = bench.experiment(d, budget=budget, graph=graph, bank=1)
    period, _, _ = scaled(d)
    at = bench.add_rounds(exp, exp.p, period)
    bench.add_end(exp, "closing", at)
    await run_until_idle(bench)
    windows, _ = exp.build()
    a0 = {w.basis: w for w in windows if w.kind == KIND_A}
    return exp, a0, slab


@cocotb.test()
@cocotb.parametrize(d=[3, 5])
async def test_slab_need(dut, d):
    """Circuit mode at d = 3 and at D_MAX: the need of a window holds
    CostSlab * (d + 1) * HALF. BUDGET is the need of A_0 X, which is
    dispatched with that limit, and A_0 Z, with one defect more, is
    released not decoded at once. The same experiment in the
    phenomenological mode dispatches both."""
    bench = await start(dut, 40 + d, engine_time=lambda w, e: 40)
    exp, a0, slab = await run_slab_need(bench, d, GRAPH_CIRCUIT)
    x, z = a0[0], a0[1]
    if x.need() != exp.budget or z.need() != exp.budget + COST_LOAD:
        bench.error(f"stimulus: needs {x.need()} and {z.need()}, budget {exp.budget}")
    dut._log.info(f"d {d}: slab {slab} words, budget {exp.budget}, "
                  f"{x.name()} launches {x.launches}, {z.name()} launches {z.launches}")
    if not x.launches or not x.launches[0][1]:
        bench.error(f"{x.name()} not dispatched at a limit equal to its need")
    if [c for _, c in z.launches] != [0]:
        bench.error(f"{z.name()} dispatched although its slab passes BUDGET")
    bench.check_all()

    exp, a0, _ = await run_slab_need(bench, d, GRAPH_PHEN)
    for w in a0.values():
        if not w.launches or not w.launches[0][1]:
            bench.error(f"phenomenological {w.name()} not dispatched")
    bench.check_all()


@cocotb.test()
async def test_slab_both_bases(dut):
    """Circuit-level experiments at D_MAX and d = 3 on banks 1 and 0, with a
    phenomenological one between them. The A windows of both bases become
    ready in one cycle, and each basis streams its slab on its own port, so
    the second dispatch of the pair comes while the first slab still
    streams. Every descriptor carries the graph and bank of its
    experiment."""
    if int(dut.NumEngines.value) < 4:
        return
    bench = await start(dut, 45, engine_time=lambda w, e: 60)
    period, _, _ = scaled(5)
    first = bench.experiment(5, graph=GRAPH_CIRCUIT, bank=1)
    middle = bench.experiment(3)
    last = bench.experiment(3, graph=GRAPH_CIRCUIT, bank=0)
    at = bench.add_rounds(first, 3 * first.p, period)
    bench.add_end(first, "closing", at)
    at = bench.add_rounds(middle, 2 * middle.p, period, start=at + period)
    bench.add_end(middle, "closing", at)
    at = bench.add_rounds(last, 3 * last.p, period, start=at + period)
    bench.add_end(last, "closing", at)
    await run_until_idle(bench)
    no_not_decoded(bench)
    pairs = 0
    for exp in (first, last):
        windows, _ = exp.build()
        for k in range(len(exp.rounds) // exp.p):
            a = [w for w in windows if w.kind == KIND_A and w.k == k]
            starts = sorted(w.launches[0][0] for w in a if w.launches)
            if len(starts) != 2:
                bench.error(f"exp{exp.ordinal} A_{k}: launches {starts}")
                continue
            words = (exp.d + 1) * ((bench.d_max + 1) // 2)
            gap = signed32(starts[1] - starts[0])
            dut._log.info(f"exp{exp.ordinal} A_{k}: X and Z dispatched {gap} "
                          f"cycles apart, slab {words} words")
            if gap > words:
                bench.error(f"exp{exp.ordinal} A_{k}: second basis waited {gap} "
                            f"cycles, past the {words}-word slab of the first")
            pairs += 1
    circuit = sum(1 for _, _, words in bench.slab_streams)
    wanted = sum(len(exp.build()[0]) for exp in (first, last))
    if circuit < wanted:
        bench.error(f"{circuit} slab streams for {wanted} circuit-level windows")
    if pairs == 0:
        bench.error("stimulus: no A pair")
    bench.check_all()


@cocotb.test()
async def test_other_basis_port(dut):
    """Design review C7 at D_MAX. A_0 X of a circuit-level experiment runs
    alone on engine 0, and its slab stream holds the X port. A_0 of a
    second circuit-level experiment closes at a sweep of offsets, so that its
    X and Z windows become ready in one cycle while the stream runs, with X
    first on the deadline tie. Z, whose port is free, must be dispatched
    within PickLatency of the cycle in which it became ready."""
    if int(dut.NumEngines.value) != 4:
        return
    bench = await start(dut, 47, engine_time=lambda w, e: 200)
    period, _, _ = scaled(5)
    held_points = 0
    for gap in range(0, 40, 3):
        await reset(bench)
        bench.engine_time = lambda w, e: 200
        words = 6 * ((bench.d_max + 1) // 2)
        first = bench.experiment(5, c=1, u=1, graph=GRAPH_CIRCUIT, bank=1,
                                 budget=NEED_BASE + COST_SLAB[GRAPH_CIRCUIT] * words + 2)
        second = bench.experiment(5, c=1, u=1, graph=GRAPH_CIRCUIT, bank=0)
        sent = {"n": 0}

        def counts(d, heavy=False, sent=sent):
            # many Z defects make A_0 Z of the first experiment hopeless
            sent["n"] += 1
            return [0, 12] if sent["n"] <= 2 else [0, 0]

        bench.counts = counts
        at = bench.add_rounds(first, 2, 4)
        bench.add_end(first, "closing", at)
        at = bench.add_rounds(second, 2, 4, start=at + 4 + gap)
        bench.add_end(second, "closing", at + 400)
        state = dict(ready={})

        def hook(bench, first=first, second=second, state=state):
            started = any(w.exp is first for _, w, _ in bench.dispatch_log)
            bench.eng_en = 0b1111 if started or bench.tick < 50 else 0b0001
            # A_0 of the second experiment closes with its second round
            if len(second.rounds) == 2 and 1 not in state["ready"]:
                state["ready"][1] = bench.tick
                state["now"] = bench.now

        await run_until_idle(bench, hook=hook)
        streams = [(t, b, n) for t, b, n in bench.slab_streams if b == 0]
        windows, _ = second.build()
        z = [w for w in windows if w.kind == KIND_A and w.basis == 1][0]
        ready = state["ready"].get(1)
        starts = [t for t, w, _ in bench.dispatch_log if w is z]
        if ready is None or not starts or not streams:
            bench.error(f"stimulus at gap {gap}: ready {ready}, starts {starts}")
            break
        hold = streams[0][0], streams[0][0] + streams[0][2] + 3
        delay = signed32(starts[0] - state["now"])
        held = hold[0] < ready + 8 < hold[1]
        held_points += held
        dut._log.info(f"gap {gap}: X port held {hold}, {z.name()} ready {ready}, "
                      f"dispatched {delay} cycles later")
        # the close is qualified within 8 cycles, then picked and issued
        if held and delay > PICK_LATENCY + 8:
            bench.error(f"gap {gap}: {z.name()} dispatched {delay} cycles after it "
                        f"became ready, behind the X slab stream")
        if bench.errors:
            break
    if held_points == 0:
        bench.error("stimulus: Z never became ready while the X port was held")
    bench.check_all()


async def run_slab_hold(bench, graph, margin, hold):
    """A circuit-level A_0 X (or a phenomenological one when hold is
    false) of a first experiment and A_0 X of a second experiment in
    `graph`, the target, wait with every engine disabled. The target has
    the later deadline but the earlier latest dispatch cycle. The engines
    come back `margin` cycles before the target's latest dispatch cycle, so
    the first window is dispatched first and its slab stream, if any, holds
    the X port while the target is picked. Returns whether the target was
    decoded and whether a stream held the port."""
    await reset(bench)
    bench.engine_time = lambda w, e: 40
    period, _, _ = scaled(3)
    latency = scaled(3)[1]
    budget = scaled(3)[2]
    gap = 40
    # A lead of d = 5 holds the port for 21 cycles, longer than the picks
    # of A_0 Z of its experiment and of the target take. Ahead of a
    # phenomenological target the lead keeps d = 3, so that its latest
    # cycle stays after the target's.
    lead_d = 5 if graph == GRAPH_CIRCUIT else 3
    first = bench.experiment(lead_d, c=1, u=1, latency=latency + gap - 1, budget=budget,
                             graph=GRAPH_CIRCUIT if hold else GRAPH_PHEN, bank=1)
    second = bench.experiment(5, c=1, u=1, latency=latency, budget=budget,
                              graph=graph, bank=0)
    sent = {"n": 0}

    def counts(d, heavy=False, sent=sent):
        # the target carries 24 X defects, which moves its latest cycle
        # ahead of the first window's
        sent["n"] += 1
        return [12, 0] if sent["n"] in (3, 4) else [0, 0]

    bench.counts = counts
    # The first experiment starts after the engines' first 50 cycles, so
    # that its A_0 X waits with the target for the engines.
    at = bench.add_rounds(first, 2, 4, start=bench.tick + 60)
    bench.add_end(first, "closing", at)
    at = bench.add_rounds(second, 2, 4, start=at + gap - 8)
    bench.add_end(second, "closing", at + 4)
    state = {}

    def hook(bench, second=second, state=state, margin=margin):
        if "on" not in state and len(second.rounds) == second.p:
            windows, _ = second.build()
            target = [w for w in windows if w.kind == KIND_A and w.basis == 0][0]
            state["on"] = (target.latest() - margin) & MASK32
            state["window"] = target
        on = "on" in state and signed32(bench.now - state["on"]) >= 0
        bench.eng_en = 0b1111 if on or bench.tick < 50 else 0

    await run_until_idle(bench, hook=hook)
    windows, _ = first.build()
    lead = [w for w in windows if w.kind == KIND_A and w.basis == 0][0]
    target = state["window"]
    if not (signed32(lead.deadline - target.deadline) < 0 and
            signed32(lead.latest() - target.latest()) > 0):
        bench.error(f"stimulus: deadlines {lead.deadline:#x} {target.deadline:#x}, "
                    f"latest {lead.latest():#x} {target.latest():#x}")
    # the lead's slab stream held the X port when the target was issued
    held = bool(hold and lead.launches and lead.launches[0][1] and
                (not target.launches or
                 signed32(target.launches[0][0] - lead.launches[0][0]) > 0))
    beside = any(w is target for w in bench.beside_log)
    return bool(target.launches and target.launches[0][1]), held, beside


async def slab_hold_sweep(dut, graph):
    bench = await start(dut, 48 + graph, engine_time=lambda w, e: 40)
    outcome = {}
    beside = []
    for margin in range(-16, 64, 2):
        alone, _, _ = await run_slab_hold(bench, graph, margin, False)
        behind, held, next_to = await run_slab_hold(bench, graph, margin, True)
        outcome[margin] = (alone, behind, held)
        if next_to:
            beside.append(margin)
        if bench.errors:
            break
    dut._log.info("target decoded by margin, alone and behind a slab stream: " +
                  " ".join(f"{m}:{int(a)}{int(b)}" for m, (a, b, _) in outcome.items()))
    if not any(held for _, _, held in outcome.values()):
        bench.error("stimulus: no slab stream held the X port")
    if len({alone for alone, _, _ in outcome.values()}) < 2:
        bench.error("stimulus: the sweep does not cross the target's latest cycle")
    # A window passed over by a hold may keep more room, but a stream never
    # costs a window its decode.
    wrong = [m for m, (alone, behind, _) in outcome.items() if alone and not behind]
    if wrong:
        bench.error(f"the target was released not decoded behind a slab stream, "
                    f"at margins {wrong}")
    # A phenomenological target needs no slab stream, so it goes out beside
    # the lead's stream. A circuit-level one never does.
    dut._log.info(f"target dispatched beside the lead's slab stream at margins {beside}")
    if graph == GRAPH_PHEN and not beside:
        bench.error("the phenomenological target never went out beside the lead's "
                    "slab stream")
    if graph == GRAPH_CIRCUIT and beside:
        bench.error(f"circuit-level target dispatched beside a slab stream of its "
                    f"port at margins {beside}")
    bench.check_all()


@cocotb.test()
async def test_slab_hold_circuit(dut):
    """A circuit-level window picked near its latest dispatch cycle while a
    slab stream holds its port is decoded wherever it would be without the
    stream."""
    if int(dut.NumEngines.value) != 4:
        return
    await slab_hold_sweep(dut, GRAPH_CIRCUIT)


@cocotb.test()
async def test_slab_hold_phen(dut):
    """The same for a phenomenological window behind the slab stream of a
    circuit-level experiment still in flight. The target needs no slab
    stream, so it is never passed over and goes out beside the stream."""
    if int(dut.NumEngines.value) != 4:
        return
    await slab_hold_sweep(dut, GRAPH_PHEN)


async def run_slab_cut(bench, margin, hold):
    """Design review C12, a second stream. A circuit-level A_0 X of a lead
    experiment and A_0 X of a target experiment wait with every engine
    disabled, as in run_slab_hold, and the engines come back `margin` cycles
    before the target's latest dispatch cycle. While the lead's slab stream
    holds the X port and has passed the target over, A_0 X of a third
    experiment, the cutter, becomes ready with a deadline 4 cycles before the
    target's and 40 cycles more room. The Z windows of the lead and the
    cutter have more defects than their BUDGET allows, and other Z windows
    finish in 2 cycles. Without `hold` the
    lead and the cutter are phenomenological and start no stream. Returns
    whether the target and the cutter were decoded and whether the cutter
    went out before the target."""
    await reset(bench)
    # Z windows finish at once, so that the X windows find idle engines
    bench.engine_time = lambda w, e: 40 if w.basis == 0 else 2
    latency = scaled(3)[1]
    gap = 40
    cut_at = 6
    ahead = 4
    graph = GRAPH_CIRCUIT if hold else GRAPH_PHEN
    # The target carries 22 X and 24 Z defects and a BUDGET of its X need,
    # so its Z window is hopeless, and the lead's deadline is one cycle
    # before the target's.
    target_budget = NEED_BASE + COST_SLAB[GRAPH_CIRCUIT] * 18 + COST_LOAD * 22
    other_budget = NEED_BASE + COST_SLAB[GRAPH_CIRCUIT] * 18 + 8
    first = bench.experiment(5, c=1, u=1, budget=other_budget, graph=graph, bank=1,
                             latency=latency + gap - 1 + other_budget - target_budget)
    second = bench.experiment(5, c=1, u=1, latency=latency, budget=target_budget,
                              graph=GRAPH_CIRCUIT, bank=0)
    at = bench.add_rounds(first, 2, 4, start=bench.tick + 60)
    for event in bench.events[-2:]:
        event["counts"] = [0, 12]
    bench.add_end(first, "closing", at)
    at = bench.add_rounds(second, 2, 4, start=at + gap - 8)
    for event in bench.events[-2:]:
        event["counts"] = [11, 12]
    bench.add_end(second, "closing", at + 4)
    state = {}

    def hook(bench, state=state):
        if "on" not in state and len(second.rounds) == second.p:
            windows, _ = second.build()
            target = [w for w in windows if w.kind == KIND_A and w.basis == 0][0]
            state["on"] = (target.latest() - margin) & MASK32
            state["window"] = target
            # the cutter closes cut_at cycles after the engines come back,
            # with its deadline `ahead` cycles before the target's
            close = (state["on"] + cut_at) & MASK32
            cutter = bench.experiment(
                5, c=1, u=1, budget=other_budget, graph=graph, bank=1,
                latency=signed32(target.deadline - ahead - close) + TAIL + other_budget)
            state["cutter"] = cutter
            tick = bench.tick + signed32(close - bench.now)
            bench.events.append(dict(at=tick - 8, kind=EVT_ROUND, exp=cutter,
                                     counts=[0, 12]))
            bench.events.append(dict(at=tick, kind=EVT_ROUND, exp=cutter,
                                     counts=[0, 12]))
            bench.add_end(cutter, "closing", tick + 4)
        on = "on" in state and signed32(bench.now - state["on"]) >= 0
        bench.eng_en = 0b1111 if on or bench.tick < 50 else 0

    await run_until_idle(bench, hook=hook)
    target = state["window"]
    windows, _ = state["cutter"].build()
    cutter = [w for w in windows if w.kind == KIND_A and w.basis == 0][0]
    lead = [w for w in first.build()[0] if w.kind == KIND_A and w.basis == 0][0]
    if not (signed32(cutter.deadline - target.deadline) == -ahead and
            signed32(lead.deadline - target.deadline) < 0 and
            signed32(lead.latest() - target.latest()) > 0):
        bench.error(f"stimulus: deadlines lead {lead.deadline:#x}, target "
                    f"{target.deadline:#x}, cutter {cutter.deadline:#x}")
    for w in [lead, target, cutter]:
        if not w.launches:
            bench.error(f"{w.name()} not launched")
    decoded = [bool(w.launches and w.launches[0][1]) for w in (target, cutter)]
    first_out = bool(decoded[1] and (not decoded[0] or signed32(
        cutter.launches[0][0] - target.launches[0][0]) < 0))
    return decoded[0], decoded[1], first_out


@cocotb.test()
async def test_slab_hold_twice(dut):
    """A circuit-level window that a slab stream has passed over is not
    passed over again by the stream of a window that joined the port's
    queue after it, so it is decoded behind the streams wherever it is
    decoded without them, and the later window still has room for its
    own wait."""
    if int(dut.NumEngines.value) != 4:
        return
    bench = await start(dut, 51, engine_time=lambda w, e: 40)
    outcome = {}
    for margin in range(-8, 64, 4):
        alone, _, _ = await run_slab_cut(bench, margin, False)
        behind, cutter, cut_first = await run_slab_cut(bench, margin, True)
        outcome[margin] = (alone, behind, cutter, cut_first)
        if bench.errors:
            break
    dut._log.info("target decoded alone and behind the streams, cutter decoded "
                  "and dispatched first, by margin: " +
                  " ".join(f"{m}:{int(a)}{int(b)}{int(c)}{int(f)}"
                           for m, (a, b, c, f) in outcome.items()))
    if len({alone for alone, _, _, _ in outcome.values()}) < 2:
        bench.error("stimulus: the sweep does not cross the target's latest cycle")
    wrong = [m for m, (alone, behind, _, _) in outcome.items() if alone and not behind]
    if wrong:
        bench.error(f"the target was released not decoded behind two slab "
                    f"streams, at margins {wrong}")
    cut = [m for m, (_, behind, _, first) in outcome.items() if behind and first]
    if cut:
        bench.error(f"the cutter's stream went ahead of the target passed over "
                    f"before it, at margins {cut}")
    lost = [m for m, (alone, _, cutter, _) in outcome.items() if alone and not cutter]
    if lost:
        bench.error(f"the cutter was released not decoded at margins {lost}")
    bench.check_all()


@cocotb.test()
async def test_restart_room(dut):
    """Round-0 packets back to back, each of one round and each aborting
    the experiment that the one before started. An abort of an experiment
    with no A close makes two F windows, and the round event of the next
    round 0 follows with fewer than four free entries, which it does not
    need. Every record is released and every window gets its final."""
    # Slow engines keep the F windows in the table, so that the aborts are
    # admitted with exactly four free entries once it has filled.
    bench = await start(dut, 49, engine_time=lambda w, e: 300)
    at = bench.tick + 4
    previous = None
    for _ in range(40):
        exp = bench.experiment(3, c=2, u=2)
        if previous is not None:
            bench.add_end(previous, "abort", at)
            at += 8
        bench.events.append(dict(at=at, kind=EVT_ROUND, exp=exp, counts=[1, 1],
                                 admitted=previous is not None))
        at += 4
        previous = exp
    bench.add_end(previous, "abort", at)
    await run_until_idle(bench)
    bench.check_all()


# =============================================================================
# Slab stream stress
# =============================================================================

# Allowances from the cycle in which a window's dependencies are met, as the
# dispatch cases at the top take them: 8 cycles to qualify the window, a
# pick already in flight, then PickLatency. Every other window picked in
# between costs a pick and an issue, and a window far from its latest
# dispatch cycle may wait for an engine that scrubs.
QUALIFY_CYCLES = 8
PICK_CYCLES = 6
ISSUE_SLOT = 8
SCRUB_WAIT = 4


def wait_margin(bench):
    """WaitMargin of the build: PickLatency, two scrub slices, AbortCycles
    and 64."""
    slice_cycles = -(-(3 * bench.d_max + 1) * bench.vpl // SCRUB_DIVISOR)
    return PICK_LATENCY + 2 * slice_cycles + ABORT_CYCLES + 64


# cases of one run of test_slab_random, each from a reset
SLAB_CASES = int(os.environ.get("SBQ_SLAB_CASES", "500"))


def slab_case(bench, rng):
    """Queue two or three experiments back to back, of both graphs, with
    BUDGET a random margin above the need of an empty window plus its slab
    wait, and L a random margin above 2 * BUDGET + Tail, so that A windows
    are ready near their latest dispatch cycle and B and F windows are when
    their A neighbours run to their limits."""
    half = (bench.d_max + 1) // 2
    count = rng.randint(2, 3)
    graphs = [rng.randint(0, 1) for _ in range(count)]
    if len(set(graphs)) == 1:
        graphs[rng.randrange(count)] ^= 1
    at = bench.tick + 4
    cases = []
    shapes = set()
    for graph in graphs:
        # Distinct d, C and U keep the windows of two experiments apart on
        # the launch port, where their deadlines can meet.
        d, c, u = rng.choice([3, 5]), rng.randint(1, 2), rng.randint(1, 2)
        while (d, c, u) in shapes:
            d, c, u = rng.choice([3, 5]), rng.randint(1, 2), rng.randint(1, 2)
        shapes.add((d, c, u))
        words = (d + 1) * half if graph == GRAPH_CIRCUIT else 0
        wait = bench.vpl + SLAB_WAIT_EXTRA if graph == GRAPH_CIRCUIT else 0
        budget = NEED_BASE + COST_SLAB[graph] * words + wait + rng.randint(-8, 64)
        latency = 2 * budget + TAIL + rng.randint(0, 24)
        exp = bench.experiment(d, c=c, u=u, latency=latency, budget=budget,
                               init_basis=rng.randint(0, 1),
                               readout_basis=rng.randint(0, 1),
                               graph=graph, bank=rng.randint(0, 1))
        period = rng.choice([4, 6, 10, 16, 30])
        rounds = rng.randint(1, 3 * exp.p + 1)
        at = bench.add_rounds(exp, rounds, period, start=at)
        kind = rng.choice(["closing", "abort"]) if rounds > 1 else "closing"
        end = at - period + rng.choice([3, 3, period, period + 40])
        bench.add_end(exp, kind, end)
        at = end + rng.randint(4, 80)
        cases.append(f"exp{exp.ordinal} {'PC'[graph]} d {d} C {exp.c} U {exp.u} "
                     f"BUDGET {budget} L {latency} rounds {rounds}/{period} {kind}")
    return "; ".join(cases)


def slab_ready_windows(bench):
    """Windows whose dependencies are met and that are not launched yet."""
    ready = []
    for exp in bench.experiments:
        windows, _ = exp.build()
        for w in windows:
            if w.launches:
                continue
            if w.kind == KIND_A:
                met = True
            elif w.alone:
                met = exp.end is not None
            else:
                met = w.lo_neighbour.finals and (
                    w.kind == KIND_F or w.hi_neighbour.finals)
            if met:
                ready.append(w)
    return ready


def slab_target(bench, rng, ready):
    """A window and a time, from now, at which the engines come back so
    that it is picked right behind a circuit-level window of its basis,
    whose slab stream then holds its port, with a room near the least that
    the oracle requires. None when no window of the pile fits."""
    order = sorted(ready, key=lambda w: (signed32(w.deadline - bench.now), w.basis))
    latest = {w: signed32(w.latest() - bench.now) for w in order}
    options = []
    for w in order:
        for ahead in range(1, len(order)):
            back = latest[w] - PICK_LATENCY - ISSUE_SLOT * ahead - rng.randint(-4, 32)
            alive = [v for v in order if latest[v] - back >= PICK_LATENCY]
            if w not in alive:
                continue
            i = alive.index(w)
            if (i == ahead and alive[i - 1].exp.graph == GRAPH_CIRCUIT and
                    alive[i - 1].basis == w.basis):
                options.append((w, back))
    return rng.choice(options) if options else None


def judge_slab_case(bench, idle, scrubbing):
    """Failures of the slab oracles in the case just run, and counts of the
    windows judged. idle holds the idle and enabled engines of every tick,
    scrubbing the enabled engines that scrub."""
    base = bench.cycle_base
    failures = []
    counts = dict(windows=0, hopeless=0, contended=0, limit=0, judged=0,
                  tight=0, passed=0, passed_tight=0, phen_held=0,
                  phen_held_tight=0, beside=0)

    def rel(cycle):
        return signed32(cycle - base)

    windows = [w for exp in bench.experiments for w in exp.build()[0]]
    finals = {}
    for now, w in bench.final_log:
        finals.setdefault(w, rel(now))
    launches = [(rel(t), w, c) for w in windows for t, c in w.launches]

    # An aborted engine is offered again only once the streams it owns
    # have ended, which the bench's idle engines do not show, so aborts
    # that can meet a stream are kept.
    dispatches = {}
    taken = []
    for now, w, copies in bench.dispatch_log:
        dispatches.setdefault(w, []).append(rel(now))
        taken.append((rel(now), w, copies))
    drops = []
    for t, _, v in bench.aborts:
        t = rel(t)
        last = [x for x in dispatches.get(v, []) if x <= t]
        if v is None or not last or t - last[-1] < v.slab_words() + 8:
            drops.append(t)

    # slab streams of one basis never overlap
    for b in (0, 1):
        streams = sorted((t, n) for t, x, n in bench.slab_streams if x == b)
        for (t1, n1), (t2, _) in zip(streams, streams[1:]):
            if t2 < t1 + n1 + 3:
                failures.append(f"basis {'XZ'[b]} slab streams at ticks {t1} "
                                f"({n1} words) and {t2} overlap")

    # A port is held from before the dispatch of a circuit-level window
    # (its pick result and issue) to the end of its stream as the
    # scheduler sees it.
    holds = {0: [], 1: []}
    for now, w, _ in bench.dispatch_log:
        if w.exp.graph == GRAPH_CIRCUIT:
            t = rel(now)
            holds[w.basis].append((t - 3, t + w.slab_words() + 4, w))

    def ready(w):
        exp = w.exp
        if w.kind == KIND_A:
            return rel(exp.rounds[(w.k + 1) * exp.p - 1]["cycle"])
        if w.alone:
            return rel(exp.end["cycle"])
        if w.lo_neighbour not in finals:
            return None
        t = finals[w.lo_neighbour] + 1
        if w.kind == KIND_B:
            if w.hi_neighbour not in finals:
                return None
            return max(t, finals[w.hi_neighbour] + 1)
        return max(t, rel(exp.end["cycle"]))

    info = {}
    for w in windows:
        r = ready(w)
        if r is None or not w.launches:
            continue
        launch = rel(w.launches[0][0])
        first = None
        for start, end, v in holds[w.basis]:
            if v is not w and start <= launch - 3 and end >= r:
                p = max(r, start)
                if first is None or p < first[0]:
                    first = (p, v)
        info[w] = dict(ready=r, launch=launch, decoded=bool(w.launches[0][1]),
                       passed=first if w.exp.graph == GRAPH_CIRCUIT else None)

    for w, s in info.items():
        counts["windows"] += 1
        r, launch = s["ready"], s["launch"]
        if w.need() > w.exp.budget:
            counts["hopeless"] += 1
            continue

        # A window that found no idle engine is judged from the cycle after
        # the scheduler sampled the first idle engine, where a pick that
        # started with none starts again. The engines of another window's
        # pick are taken from its pick result, up to 3 cycles before its
        # dispatch. A window that met a kept abort, or ran twice, is not
        # judged.
        contended = (len(w.launches) > 1 or
                     any(r - ABORT_CYCLES <= t < launch for t in drops))
        start = r + QUALIFY_CYCLES + PICK_CYCLES

        def free(t):
            return idle.get(t, 1) & ~sum(
                c for d, v, c in taken if v is not w and t <= d <= t + 3)

        waits = [t for t in range(r, launch) if not free(t)]
        if waits:
            start = max(start, waits[-1] + 2)

        # A window WaitMargin or more from its latest dispatch cycle waits
        # for scrubbing engines until two are idle. A pick that finds them
        # scrubbing dispatches nothing and runs out, so the window is judged
        # from the end of a pick started in the cycle after the last such
        # sample.
        margin = wait_margin(bench)
        scrub_waits = [t for t in range(r, launch)
                       if rel(w.latest()) - t >= margin and scrubbing.get(t, 0)
                       and popcount(free(t)) < 2]
        if scrub_waits:
            start = max(start, scrub_waits[-1] + 2 + PICK_CYCLES)

        # A copy withdrawn while the window waits means that the engines
        # ran short, so the window is judged from the cycle after the
        # scheduler saw that copy's engine idle again.
        for t, e, _ in bench.drops:
            t = rel(t)
            if r - ABORT_CYCLES <= t < launch:
                back = next((x for x in range(t + 1, t + 400)
                             if (idle.get(x, 0) >> e) & 1), t + 400)
                start = max(start, back + 1)

        # Windows picked ahead of this one: launched while it waited, or
        # ahead of it in deadline order and launched with its decision or
        # later, where a pick of theirs may have been dropped.
        def ahead(v):
            return (signed32(v.deadline - w.deadline), v.basis) <= (0, w.basis)

        others = sum(1 for t, v, _ in launches if v is not w and (
            start <= t < launch or
            (launch <= t <= launch + ISSUE_SLOT and ahead(v))))
        others += sum(1 for v, sv in info.items() if v is not w and ahead(v) and
                      sv["ready"] <= launch and sv["launch"] > launch + ISSUE_SLOT)

        # The stated limit: a window that another window of its basis
        # precedes in the pass order waits for that window's stream too.
        # Windows passed over within a qualify and a pick of each other are
        # taken as passed over together.
        limit = None
        if s["passed"] is not None:
            p, hold = s["passed"]
            for u, su in info.items():
                if (u is w or u is hold or su["passed"] is None or
                        u.basis != w.basis):
                    continue
                if (su["passed"][0] <= p + QUALIFY_CYCLES + PICK_CYCLES and
                        su["decoded"] and p < su["launch"] < launch):
                    limit = u

        # A pick that no urgent window needs waits for windows that become
        # ready while this one can be picked, a qualify each.
        near = sum(1 for v, sv in info.items() if v is not w and
                   start - QUALIFY_CYCLES <= sv["ready"] < launch)
        room = rel(w.latest()) - start
        allowance = PICK_LATENCY + ISSUE_SLOT * others + QUALIFY_CYCLES * near
        held = [(a, e, v.name()) for a, e, v in holds[w.basis]
                if v is not w and a <= launch and e >= r]
        around = sorted((t, v.name(), c) for t, v, c in launches
                        if r - 16 <= t <= launch + 12)
        text = (f"{w.name()} ready {r} pickable {start} latest {rel(w.latest())} "
                f"room {room} allowance {allowance} ({others} picked ahead, "
                f"{near} ready meanwhile), "
                f"need {w.need()} BUDGET {w.exp.budget}, launched {launch} "
                f"{'decoded' if s['decoded'] else 'not decoded'}, holds {held}, "
                f"launches {around}")
        if contended:
            counts["contended"] += 1
        elif limit is not None:
            counts["limit"] += 1
        elif room >= allowance:
            counts["judged"] += 1
            counts["tight"] += room < allowance + ISSUE_SLOT
            if s["passed"] is not None:
                counts["passed"] += 1
                counts["passed_tight"] += any(
                    a <= start < e and room < allowance + e - start
                    for a, e, v in holds[w.basis] if v is not w)
            if w.exp.graph == GRAPH_PHEN and held:
                counts["phen_held"] += 1
                # held when it could be picked, with too little room to wait
                # for the end of the hold
                counts["phen_held_tight"] += any(
                    a <= start < e and room < allowance + e - start
                    for a, e, v in holds[w.basis] if v is not w)
            if not s["decoded"]:
                failures.append(f"must be decoded: {text}")

        # a phenomenological window never waits for a slab stream
        if w.exp.graph == GRAPH_PHEN and s["decoded"] and not contended and held:
            counts["beside"] += any(v is w for v in bench.beside_log)
            bound = allowance + SCRUB_WAIT
            if launch - 1 - start > bound:
                failures.append(f"phenomenological window dispatched "
                                f"{launch - 1 - start} cycles after it could be "
                                f"picked, past {bound}: {text}")
    return failures, counts


@cocotb.test()
async def test_slab_random(dut):
    """Random traffic of both graphs and both bases with slab streams of
    every length on four engines. Every window with room for its need,
    PickLatency and its waits (SlabWait for a circuit-level window) and an
    idle engine throughout is decoded, no phenomenological window waits
    for a slab stream, and the slab streams of one basis never overlap.
    SBQ_SLAB_SEED picks the seed."""
    if int(dut.NumEngines.value) != 4:
        return
    seed = int(os.environ.get("SBQ_SLAB_SEED", "2"))
    only = os.environ.get("SBQ_SLAB_CASE")
    bench = await start(dut, 7200 + seed)
    totals = {}
    for case in range(SLAB_CASES):
        if only is not None and case != int(only):
            continue
        # each case has seeds of its own, so that it runs alone the same
        rng = random.Random(f"slab {seed} {case}")
        await reset(bench)
        bench.rng = random.Random(f"bench {seed} {case}")
        bench.rd_ready_prob = 1.0
        times = {}

        def final_delay(w):
            # Half of the verdicts come late, up to the 54 cycles after the
            # deadline that record assembly allows, so that B and F windows
            # become ready near their own latest dispatch cycles while the
            # engines are free.
            if rng.random() < 0.5:
                return rng.randint(1, 12)
            return rng.randint(1, max(1, signed32(w.deadline - bench.now) + 54))

        def engine_time(w, e, times=times):
            # a copy runs short, long or to its work limit
            if w not in times:
                roll = rng.random()
                times[w] = (rng.randint(8, 40) if roll < 0.6 else
                            rng.randint(40, 160) if roll < 0.85 else 1 << 20)
            return times[w]

        bench.final_delay = final_delay

        bench.engine_time = engine_time
        stimulus = slab_case(bench, rng)

        # Every engine is disabled a few times, so that windows pile up and
        # are picked in a row once the engines come back. Each time, the
        # engines come back a random margin before the latest dispatch
        # cycle of a window picked at random among the ready ones.
        span = bench.events[-1]["at"] + 200 - bench.tick
        starts = sorted(bench.tick + rng.randint(0, span)
                        for _ in range(rng.randint(1, 4)))
        off = []
        full = (1 << bench.engines) - 1
        idle = {}
        scrubbing = {}

        def hook(bench, idle=idle, scrubbing=scrubbing, starts=starts, off=off,
                 full=full):
            if starts and bench.tick >= starts[0]:
                starts.pop(0)
                if not off or off[-1][1] <= bench.tick:
                    off.append([bench.tick, bench.tick + rng.randint(20, 250), None])
            if off and off[-1][1] == bench.tick and off[-1][2] is None:
                ready = slab_ready_windows(bench)
                target = slab_target(bench, rng, ready) if ready else None
                if target is None and ready:
                    w = rng.choice(ready)
                    target = (w, signed32(w.latest() - bench.now) - rng.randint(8, 60))
                if target is not None:
                    off[-1][1] = bench.tick + max(0, min(target[1], 300))
                    off[-1][2] = target[0].name()
                else:
                    off[-1][2] = "none"
            bench.eng_en = 0 if off and off[-1][0] <= bench.tick < off[-1][1] else full
            idle[bench.tick] = sum(1 << e for e, eng in enumerate(bench.eng)
                                   if eng["state"] == "idle") & bench.eng_en
            scrubbing[bench.tick] = sum(1 << e for e, eng in enumerate(bench.eng)
                                        if eng["state"] == "scrub") & bench.eng_en

        before = len(bench.errors)
        await run_until_idle(bench, limit=30000, hook=hook)
        failures, counts = judge_slab_case(bench, idle, scrubbing)
        stimulus += f"; engines off {[tuple(x) for x in off]}"
        for text in failures:
            bench.error(text)
        try:
            bench.check_all()
        except AssertionError:
            pass
        for key, value in counts.items():
            totals[key] = totals.get(key, 0) + value
        if len(bench.errors) > before:
            bench.errors[before:] = [f"seed {seed} case {case} ({stimulus}): {text}"
                                     for text in bench.errors[before:]]
            dut._log.error(f"seed {seed} case {case}: {stimulus}")
    dut._log.info(f"seed {seed}, {SLAB_CASES} cases: {totals}")
    if bench.errors:
        raise AssertionError("\n".join(bench.errors[:40]))


@cocotb.test()
async def test_slab_dropped_issue(dut):
    """A circuit-level d = 5 experiment whose A windows have no room, so
    that B_0 and F_1 of both bases become ready together as the A results
    come back not decoded. Every engine is disabled `cut` cycles after the
    last of them becomes ready, which drops the pick or issue in flight at
    some cuts, and the engines come back 20 cycles before the latest
    dispatch cycle of B_0 X. B_0 X, the earliest ready window, must then be
    dispatched first and decoded at every cut."""
    if int(dut.NumEngines.value) != 4:
        return
    bench = await start(dut, 53, engine_time=lambda w, e: 40)
    full = (1 << bench.engines) - 1
    outcome = {}
    for cut in range(0, 20, 2):
        await reset(bench)
        bench.engine_time = lambda w, e: 40
        bench.rd_ready_prob = 1.0
        bench.counts = lambda d, heavy=False: [1, 1]
        exp = bench.experiment(5, c=2, u=2, graph=GRAPH_CIRCUIT, bank=1,
                               budget=199, latency=653)
        at = bench.add_rounds(exp, 8, 4, start=bench.tick + 4)
        bench.add_end(exp, "closing", at)
        state = {}

        def hook(bench, exp=exp, state=state, cut=cut):
            windows = exp.build()[0]
            later = [w for w in windows if w.kind != KIND_A]
            if "ready" not in state and len(later) == 4 and all(
                    w.lo_neighbour.finals for w in later):
                b0x = [w for w in later if w.kind == KIND_B and w.basis == 0][0]
                state.update(ready=bench.tick, window=b0x,
                             back=bench.tick + signed32(b0x.latest() - bench.now) - 20)
            off = "ready" in state and state["ready"] + cut <= bench.tick < state["back"]
            bench.eng_en = 0 if off else full

        await run_until_idle(bench, hook=hook)
        x = state["window"]
        order = [w.name() for _, w, _ in bench.dispatch_log if w.kind != KIND_A]
        outcome[cut] = (bool(x.launches and x.launches[0][1]), order)
    dut._log.info("B_0 X decoded and dispatch order by cut: " +
                  " ".join(f"{c}:{int(d)} {'/'.join(o)}" for c, (d, o) in outcome.items()))
    lost = [c for c, (decoded, _) in outcome.items() if not decoded]
    if lost:
        bench.error(f"B_0 X released not decoded 20 cycles before its latest "
                    f"dispatch cycle, at cuts {lost}")
    late = [c for c, (_, order) in outcome.items() if order and order[0] != x.name()]
    if late:
        bench.error(f"another window dispatched ahead of B_0 X at cuts {late}")
    bench.check_all()


# =============================================================================
# Builds
# =============================================================================

SOURCES = [
    sbq_runner.RTL / "sbq_pkg.sv",
    sbq_runner.RTL / "sbq_ram_1r1w.sv",
    sbq_runner.RTL / "sbq_sched_edf.sv",
    sbq_runner.RTL / "sbq_sched_pick.sv",
    sbq_runner.RTL / "sbq_sched_records.sv",
    sbq_runner.RTL / "sbq_sched_engines.sv",
    sbq_runner.RTL / "sbq_sched_qualify.sv",
    sbq_runner.RTL / "sbq_sched_issue.sv",
    sbq_runner.RTL / "sbq_sched_table.sv",
    sbq_runner.RTL / "sbq_sched_windows.sv",
    sbq_runner.RTL / "sbq_scheduler.sv",
    sbq_runner.TB / "sbq_scheduler_tb.sv",
]

ALL_TESTS = None
TWO_ENGINE_TESTS = [
    "test_d3_end_to_end", "test_closing_after_a_close", "test_abort",
    "test_preemption", "test_deadline_abort", "test_late_dispatch",
    "test_pairing", "test_checker_requeue", "test_share_hopeless",
    "test_random"]


# Tests that fail on the current RTL, with their known issues. Each runs in
# a pytest item of its own, marked as a strict expected failure, so that the
# other tests of the build must still pass and a fixed issue fails the run
# until its entry is removed.
KNOWN_ISSUES = {}


def build(name, engines, cycle_start, tests, known=None):
    only = os.environ.get("SBQ_SCHEDULER_TESTS")
    if only:
        tests = only.split(",")
    names = "|".join(KNOWN_ISSUES)
    if known:
        test_filter = rf"\.({known})$"
    elif tests is None and not only and KNOWN_ISSUES:
        test_filter = rf"^(?!.*\.({names})(/|$))"
    else:
        test_filter = None
    sbq_runner.run(
        "sbq_scheduler_tb",
        [str(s) for s in SOURCES],
        "test_scheduler",
        name,
        parameters=dict(DMax=5, NumEngines=engines, CycleStart=cycle_start),
        testcase=None if known else tests,
        test_filter=test_filter,
    )


def test_scheduler_e4():
    build("scheduler_e4", 4, 0xFFFFF000, ALL_TESTS)


# The item exists only while an issue is listed, so that no empty
# parameter set is reported as a skip.
if KNOWN_ISSUES:

    @pytest.mark.parametrize("known", [
        pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=text))
        for name, text in KNOWN_ISSUES.items()])
    def test_scheduler_e4_known(known):
        build("scheduler_e4", 4, 0xFFFFF000, None, known=known)


def test_scheduler_e2():
    build("scheduler_e2", 2, 0, TWO_ENGINE_TESTS)
