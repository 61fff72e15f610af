# =============================================================================
# test_checker.py : duplicate checker tests against a model of its rules
# =============================================================================

import os
import random
from collections import deque
from dataclasses import dataclass, replace

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import sbq_runner

# =============================================================================
# Build sizes and struct layouts, from the shared type definitions
# =============================================================================

WIN_ENTRIES = 16
WIN_W = 4
REL_W = 3
STEP_W = 16
CHECK_W = 32
ROUND_W = 15
FLAG_NAMES = ["overflow", "not_decoded", "duplicated", "voted", "mismatch",
              "aborted"]
FLAG = {name: 1 << bit for bit, name in enumerate(FLAG_NAMES)}
KIND_A, KIND_B, KIND_F = 0, 1, 2

# Pipeline timing of the checker, in clock edges: a window picked at edge p
# is decided at p + 3 and its final result is visible after edge p + 5. A
# software retirement pulse seen at edge k acts at edge k + 1.
PICK_TO_FINAL = 5
DECIDE_TO_FINAL = 2
MODEL_LAG = PICK_TO_FINAL
# a complete window waits at most this long for its pick
PICK_BOUND = 2 * WIN_ENTRIES + 8


def clog2(value):
    return 1 if value <= 1 else (value - 1).bit_length()


def popcount(value):
    return bin(value).count("1")


class Layout:
    """Packs and unpacks result_t, win_info_t and final_t."""

    def __init__(self, d_max, engines):
        self.d_max = d_max
        self.engines = engines
        self.dq = d_max * d_max
        self.vpl = ((d_max + 1) * (d_max + 1) + 1) // 2
        self.eng_w = clog2(engines)
        self.result = [
            ("win", WIN_W), ("overflow", 1), ("backstop", 1), ("aborted", 1),
            ("steps", STEP_W), ("grow_sig", CHECK_W),
            ("fuse_check", CHECK_W), ("peel_sig", CHECK_W),
            ("data_mask", self.dq), ("cross_lo", self.vpl),
            ("cross_hi", self.vpl)]
        self.info = [
            ("win", WIN_W), ("basis", 1), ("kind", 2), ("rel", REL_W),
            ("section", 2), ("first_round", ROUND_W),
            ("last_round", ROUND_W), ("d", 5), ("limit", 16),
            ("deadline", 32), ("carry", 6), ("lo_target_en", 1),
            ("lo_target", WIN_W), ("hi_target_en", 1), ("hi_target", WIN_W),
            ("copies", engines), ("primary", self.eng_w)]
        self.info_w = sum(width for _, width in self.info)
        self.result_w = sum(width for _, width in self.result)
        self.final = [("info", self.info_w), ("flags", 6),
                      ("data_mask", self.dq), ("cross_lo", self.vpl),
                      ("cross_hi", self.vpl)]

    @staticmethod
    def pack(fields, values):
        word = 0
        for name, width in fields:
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), (name, value)
            word = (word << width) | value
        return word

    @staticmethod
    def unpack(fields, word):
        values = {}
        for name, width in reversed(fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


# =============================================================================
# Engine results
# =============================================================================

@dataclass(frozen=True)
class Payload:
    """What an engine delivers for one window."""
    overflow: int = 0
    grow_sig: int = 0
    fuse_check: int = 0
    peel_sig: int = 0
    data_mask: int = 0
    cross_lo: int = 0
    cross_hi: int = 0
    aborted: int = 0
    backstop: int = 0

    def stages(self):
        return (self.grow_sig, self.fuse_check,
                (self.peel_sig, self.data_mask, self.cross_lo, self.cross_hi))

    def masks(self):
        return (self.data_mask, self.cross_lo, self.cross_hi)


def random_payload(rng, layout, overflow_rate=0.1):
    return Payload(
        overflow=int(rng.random() < overflow_rate),
        grow_sig=rng.getrandbits(CHECK_W),
        fuse_check=rng.getrandbits(CHECK_W),
        peel_sig=rng.getrandbits(CHECK_W),
        data_mask=rng.getrandbits(layout.dq),
        cross_lo=rng.getrandbits(layout.vpl),
        cross_hi=rng.getrandbits(layout.vpl))


# faults that change exactly one stage of the comparison
FAULTS = ["grow", "fuse", "peel_sig", "data_mask", "cross_lo", "cross_hi"]
FAULT_STAGE = {"grow": 0, "fuse": 1, "peel_sig": 2, "data_mask": 2,
               "cross_lo": 2, "cross_hi": 2}


def faulty(payload, fault, bit=0, layout=None):
    """The payload with one bit of one field flipped."""
    if fault == "grow":
        return replace(payload, grow_sig=payload.grow_sig ^ (1 << (bit % CHECK_W)))
    if fault == "fuse":
        return replace(payload, fuse_check=payload.fuse_check ^ (1 << (bit % CHECK_W)))
    if fault == "peel_sig":
        return replace(payload, peel_sig=payload.peel_sig ^ (1 << (bit % CHECK_W)))
    if fault == "data_mask":
        return replace(payload, data_mask=payload.data_mask ^ (1 << (bit % layout.dq)))
    if fault == "cross_lo":
        return replace(payload, cross_lo=payload.cross_lo ^ (1 << (bit % layout.vpl)))
    if fault == "cross_hi":
        return replace(payload, cross_hi=payload.cross_hi ^ (1 << (bit % layout.vpl)))
    raise ValueError(fault)


def aborted_payload(rng, layout):
    return replace(random_payload(rng, layout), aborted=1)


def backstop_payload(rng, layout):
    """A copy stopped by the cycle backstop, with masks of its own."""
    return replace(random_payload(rng, layout), aborted=1, backstop=1)


# =============================================================================
# Checker model
# =============================================================================

@dataclass
class ModelWindow:
    state: str = "idle"
    info: dict = None
    pending: int = 0
    reported: int = 0
    aborted: int = 0
    data: dict = None
    complete_since: int = None


@dataclass
class Expected:
    final: dict
    stats: dict
    last_err: int
    chosen: int
    requeue: bool = False


class CheckerModel:
    """The checker rules, edge by edge. Picks are taken from the design's
    final results (the order among complete windows is free) and checked to
    be legal."""

    def __init__(self, engines):
        self.n = engines
        self.full = (1 << engines) - 1
        self.win = [ModelWindow() for _ in range(WIN_ENTRIES)]
        self.retired = 0
        self.sw_q = 0
        self.partners = [0] * engines
        self.lone = [0] * engines
        self.outvoted = 0
        self.history = []   # (edge, window, Expected)
        self.retirements = []   # (edge, mask, by_checker)

    # ------------------------------------------------------------- helpers

    def strikes(self, engine, partners, lone, exclude):
        return popcount(partners[engine] & ~exclude) + lone[engine]

    def complete(self, w):
        win = self.win[w]
        return (win.state == "wait" and (win.pending & ~self.retired) == 0
                and (win.reported != 0 or win.info["copies"] == 0))

    # -------------------------------------------------------------- verdict

    def decide(self, w, eng_en):
        n = self.n
        win = self.win[w]
        assert win.state == "final", f"decision for window {w} not picked"

        # software retirement first, never the last enabled engine
        active = eng_en & ~self.retired & self.full
        request = self.sw_q & ~self.retired
        spared = 0
        if active and (active & ~request) == 0:
            spared = active & -active
        sw = request & ~spared
        retired_pre = self.retired | sw
        active_pre = eng_en & ~retired_pre & self.full
        may_retire = popcount(active_pre) >= 3

        copies = win.info["copies"]
        slots = [e for e in range(n) if copies >> e & 1][:3]
        delivered = [e for e in slots if win.reported >> e & 1
                     and not retired_pre >> e & 1]
        usable = [e for e in delivered if not win.aborted >> e & 1]
        lost = [e for e in delivered if win.aborted >> e & 1]

        err = 0
        pair = None
        outvoted = []
        candidates = list(usable)
        if len(usable) == 2:
            a, b = usable
            for stage in range(3):
                if win.data[a].stages()[stage] != win.data[b].stages()[stage]:
                    err |= 1 << stage
            if err:
                pair = (a, b)
        elif len(usable) == 3:
            minority = set()
            split = False
            for stage in range(3):
                values = [win.data[e].stages()[stage] for e in usable]
                if len(set(values)) == 1:
                    continue
                err |= 1 << stage
                if len(set(values)) == 3:
                    split = True
                    continue
                for k, value in enumerate(values):
                    if values.count(value) == 1:
                        minority.add(usable[k])
            if not split:
                outvoted = sorted(minority)
                rest = [e for e in usable if e not in minority]
                if rest:
                    candidates = rest

        partners = list(self.partners)
        lone = list(self.lone)
        if pair:
            a, b = pair
            partners[a] |= 1 << b
            partners[b] |= 1 << a
        for e in outvoted + lost:
            lone[e] = min(2, lone[e] + 1)
        voted_once = self.outvoted
        for e in outvoted:
            voted_once |= 1 << e

        primary = win.info["primary"]

        def rank(e):
            return (self.strikes(e, self.partners, self.lone, sw),
                    0 if e == primary else 1, e)

        preferred = min(candidates, key=rank) if candidates else None

        def post(e):
            return self.strikes(e, partners, lone, sw)

        # one partner and one outvote are two different partners
        qualifying = [e for e in delivered if may_retire and (
            popcount(partners[e] & ~sw) >= 2 or lone[e] >= 2
            or (partners[e] & ~sw and voted_once >> e & 1))]
        retire = None
        if qualifying:
            retire = min(qualifying, key=lambda e: (
                -post(e), 1 if e == preferred else 0, e))
        remaining = [e for e in candidates if e != retire]
        chosen = min(remaining, key=rank) if remaining else None

        retire_all = sw | ((1 << retire) if retire is not None else 0)
        # A window with no copy to use goes back to the scheduler when a
        # copy that finished without an abort was left out only because its
        # engine is retired by now.
        retired_now = retired_pre | retire_all
        requeue = chosen is None and any(
            win.reported >> e & 1 and not win.aborted >> e & 1
            and retired_now >> e & 1 for e in slots)
        self.outvoted = voted_once
        self.apply_retirement(retire_all, partners, lone)

        own = 0
        if chosen is None:
            own |= FLAG["not_decoded"]
        elif win.data[chosen].overflow:
            own |= FLAG["overflow"]
        if len(usable) >= 2:
            own |= FLAG["duplicated"]
        if len(usable) == 3:
            own |= FLAG["voted"]
        if err:
            own |= FLAG["mismatch"]
        masks = win.data[chosen].masks() if chosen is not None else (0, 0, 0)
        final = {"info": dict(win.info, deadline=0),
                 "flags": own | win.info["carry"],
                 "data_mask": masks[0], "cross_lo": masks[1],
                 "cross_hi": masks[2]}
        compared = usable if len(usable) >= 2 else []
        engines = (list(compared) + [0, 0, 0])[:3]
        last_err = (err | engines[0] << 4 | engines[1] << 8 | engines[2] << 12
                    | int(len(usable) == 3) << 16)
        stats = {name: int(bool(own & FLAG[name])) for name in
                 ("duplicated", "voted", "overflow", "not_decoded",
                  "mismatch")}
        return Expected(final, stats, last_err, chosen, requeue), retire_all, retire

    def apply_retirement(self, retire_all, partners, lone):
        for e in range(self.n):
            if retire_all >> e & 1:
                partners[e] = 0
                lone[e] = 0
            else:
                partners[e] &= ~retire_all
        self.partners = partners
        self.lone = lone
        self.outvoted &= ~retire_all
        self.retired |= retire_all

    # ----------------------------------------------------------------- edge

    def edge(self, k, inputs, pick, decide, final_win):
        """Applies clock edge k. pick, decide and final_win name the window
        the design picked, decided and finished at this edge, or None."""
        expected = None
        retire_all = 0
        retire = None

        # results, with the state before the edge
        accepted = []
        for e, payload in inputs["results"].items():
            w = payload[0]
            win = self.win[w]
            if (win.state == "wait" and win.pending >> e & 1
                    and not self.retired >> e & 1):
                accepted.append((e, w, payload[1]))
        if pick is not None:
            assert self.complete(pick), f"window {pick} picked before complete"
        if decide is not None:
            expected, retire_all, retire = self.decide(decide, inputs["eng_en"])
        else:
            active = inputs["eng_en"] & ~self.retired & self.full
            request = self.sw_q & ~self.retired
            spared = 0
            if active and (active & ~request) == 0:
                spared = active & -active
            retire_all = request & ~spared
            if retire_all:
                self.apply_retirement(retire_all, list(self.partners), list(self.lone))
        retired_before = self.retired & ~retire_all

        for e, w, payload in accepted:
            win = self.win[w]
            win.reported |= 1 << e
            if payload.aborted:
                win.aborted |= 1 << e
            win.data[e] = payload
        for w in range(WIN_ENTRIES):
            self.win[w].pending &= ~retired_before
        for e, w, _ in accepted:
            self.win[w].pending &= ~(1 << e)
        if inputs["drop"] is not None:
            e, w = inputs["drop"]
            self.win[w].pending &= ~(1 << e)
        if inputs["launch"] is not None:
            info = inputs["launch"]
            win = self.win[info["win"]]
            assert win.state in ("idle", "wait")
            win.state = "wait"
            win.info = dict(info)
            win.pending = info["copies"] & ~retired_before
            win.reported = 0
            win.aborted = 0
            win.data = {}
            win.complete_since = None
        if pick is not None:
            self.win[pick].state = "final"
        if final_win is not None:
            assert self.win[final_win].state == "final"
            self.win[final_win].state = "idle"
        self.sw_q = inputs["retire"]

        for w in range(WIN_ENTRIES):
            win = self.win[w]
            if self.complete(w):
                if win.complete_since is None:
                    win.complete_since = k
                assert k - win.complete_since < PICK_BOUND, (
                    f"window {w} complete since edge {win.complete_since}")
            else:
                win.complete_since = None
        if retire_all:
            self.retirements.append((k, retire_all, retire))
        return expected, retire_all


# =============================================================================
# Bench
# =============================================================================

def out_window(out):
    """Window of a final result or a requeue on the port, or None."""
    if out.get("final_valid"):
        return out["final"]["info"]["win"]
    if out.get("requeue_valid"):
        return out["requeue_win"]
    return None


def idle_inputs(engines, eng_en):
    return {"results": {}, "launch": None, "drop": None, "retire": 0,
            "eng_en": eng_en}


class Bench:
    """Drives one edge per falling edge, keeps the model MODEL_LAG edges
    behind the design so that picks and decisions are known."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.d_max = int(os.environ.get("SBQ_DMAX", "11"))
        self.engines = int(os.environ.get("SBQ_ENGINES", "4"))
        self.layout = Layout(self.d_max, self.engines)
        self.rng = random.Random(seed)
        self.full = (1 << self.engines) - 1
        self.eng_en = self.full
        self.model = CheckerModel(self.engines)
        self.edge_count = 0
        self.records = deque()
        self.finals = []          # (edge, final dict) seen on the port
        self.finals_checked = 0
        self.requeues_checked = 0
        self.chosen = []          # (edge, window, chosen engine) from the model
        self.retire_events = 0
        self.stat_retired = 0
        self.next = idle_inputs(self.engines, self.eng_en)
        self.in_reset = False

    async def start(self, reset_cycles=4):
        # reset before the first clock edge, so that no assertion sees the
        # random initial state
        self.drive(idle_inputs(self.engines, self.eng_en))
        await sbq_runner.pre_reset(self.dut)
        cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start(start_high=False))
        for _ in range(reset_cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        await FallingEdge(self.dut.clk_i)

    # ---------------------------------------------------------------- drive

    def drive(self, inputs):
        dut = self.dut
        layout = self.layout
        valid = 0
        word = 0
        for e in range(self.engines):
            if e in inputs["results"]:
                w, payload = inputs["results"][e]
                valid |= 1 << e
                fields = {"win": w, "overflow": payload.overflow,
                          "backstop": payload.backstop,
                          "aborted": payload.aborted,
                          "steps": self.rng.getrandbits(STEP_W),
                          "grow_sig": payload.grow_sig,
                          "fuse_check": payload.fuse_check,
                          "peel_sig": payload.peel_sig,
                          "data_mask": payload.data_mask,
                          "cross_lo": payload.cross_lo,
                          "cross_hi": payload.cross_hi}
            else:
                fields = {name: self.rng.getrandbits(width)
                          for name, width in layout.result}
                fields["win"] = self.rng.randrange(WIN_ENTRIES)
            word |= Layout.pack(layout.result, fields) << (e * layout.result_w)
        dut.result_valid_i.value = valid
        dut.result_i.value = word
        if inputs["launch"] is not None:
            dut.launch_valid_i.value = 1
            dut.launch_i.value = Layout.pack(layout.info, inputs["launch"])
        else:
            dut.launch_valid_i.value = 0
            dut.launch_i.value = self.rng.getrandbits(layout.info_w)
        if inputs["drop"] is not None:
            dut.drop_valid_i.value = 1
            dut.drop_engine_i.value = inputs["drop"][0]
            dut.drop_win_i.value = inputs["drop"][1]
        else:
            dut.drop_valid_i.value = 0
            dut.drop_engine_i.value = self.rng.randrange(self.engines)
            dut.drop_win_i.value = self.rng.randrange(WIN_ENTRIES)
        dut.eng_en_i.value = inputs["eng_en"]
        dut.retire_i.value = inputs["retire"]

    def sample(self):
        dut = self.dut
        out = {"final_valid": int(dut.final_valid_o.value),
               "requeue_valid": int(dut.requeue_valid_o.value),
               "retired": int(dut.retired_o.value),
               "stat_window": int(dut.stat_window_o.value),
               "stat_duplicated": int(dut.stat_duplicated_o.value),
               "stat_voted": int(dut.stat_voted_o.value),
               "stat_overflow": int(dut.stat_overflow_o.value),
               "stat_not_decoded": int(dut.stat_not_decoded_o.value),
               "stat_mismatch": int(dut.stat_mismatch_o.value),
               "stat_retired": int(dut.stat_retired_o.value),
               "last_err_valid": int(dut.last_err_valid_o.value),
               "last_err": int(dut.last_err_o.value)}
        if out["final_valid"]:
            final = Layout.unpack(self.layout.final, int(dut.final_o.value))
            final["info"] = Layout.unpack(self.layout.info, final["info"])
            assert int(dut.final_win_o.value) == final["info"]["win"]
            out["final"] = final
        if out["requeue_valid"]:
            assert not out["final_valid"], "final result and requeue together"
            out["requeue_win"] = int(dut.requeue_win_o.value)
        return out

    # ----------------------------------------------------------------- step

    async def step(self):
        """Applies self.next at the coming rising edge."""
        inputs = self.next
        inputs["eng_en"] = self.eng_en
        self.drive(inputs)
        self.next = idle_inputs(self.engines, self.eng_en)
        await FallingEdge(self.dut.clk_i)
        out = self.sample()
        self.edge_count += 1
        if not self.in_reset:
            self.records.append((self.edge_count, inputs, out))
            if out["final_valid"]:
                self.finals.append((self.edge_count, out["final"]))
            while len(self.records) > MODEL_LAG:
                self.advance_model()
        return out

    def advance_model(self):
        k, inputs, out = self.records.popleft()
        later = {edge: o for edge, _, o in self.records}
        pick = out_window(later.get(k + PICK_TO_FINAL, {}))
        decide = out_window(later.get(k + DECIDE_TO_FINAL, {}))
        final_win = out_window(out)
        expected, retire_all = self.model.edge(k, inputs, pick, decide, final_win)
        assert out["retired"] == self.model.retired, (
            f"edge {k}: retired 0x{out['retired']:x}, model 0x{self.model.retired:x}")
        if retire_all:
            self.retire_events += 1
        assert out["stat_retired"] == int(retire_all != 0), f"edge {k}: retired pulse"
        if expected is not None:
            got = later[k + DECIDE_TO_FINAL]
            self.check_final(k + DECIDE_TO_FINAL, got, expected)
            self.chosen.append((k, decide, expected.chosen))
        if not out["final_valid"]:
            for name in ("window", "duplicated", "voted", "overflow",
                         "not_decoded", "mismatch"):
                assert out["stat_" + name] == 0, f"edge {k}: stat {name} without a final"
            assert out["last_err_valid"] == 0, f"edge {k}: last_err_valid without a final"

    def check_final(self, edge, out, expected):
        want = expected.final
        tag = f"edge {edge} window {want['info']['win']}"
        assert out["requeue_valid"] == int(expected.requeue), f"{tag}: requeue"
        if expected.requeue:
            assert out["stat_window"] == 0, tag
            self.requeues_checked += 1
            return
        final = out["final"]
        assert final["info"] == want["info"], f"{tag}: info {final['info']} != {want['info']}"
        assert final["flags"] == want["flags"], (
            f"{tag}: flags {final['flags']:06b} != {want['flags']:06b}")
        for name in ("data_mask", "cross_lo", "cross_hi"):
            assert final[name] == want[name], f"{tag}: {name}"
        assert out["stat_window"] == 1, tag
        for name, value in expected.stats.items():
            assert out["stat_" + name] == value, f"{tag}: stat {name}"
        assert out["last_err_valid"] == expected.stats["mismatch"], f"{tag}: last_err_valid"
        if expected.stats["mismatch"]:
            assert out["last_err"] == expected.last_err, (
                f"{tag}: last_err 0x{out['last_err']:x} != 0x{expected.last_err:x}")
        self.finals_checked += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def flush(self):
        """Runs idle edges until every final result has been checked."""
        for _ in range(MODEL_LAG + 2):
            await self.step()

    async def core_reset(self, cycles=3):
        """Core reset in the middle of traffic. Checks stop for the edges
        whose picks the reset cut, and the model starts again."""
        self.records.clear()
        self.in_reset = True
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            self.next = idle_inputs(self.engines, self.eng_en)
            await self.step()
            assert int(self.dut.final_valid_o.value) == 0
            assert int(self.dut.retired_o.value) == 0
        self.dut.rst_ni.value = 1
        self.model = CheckerModel(self.engines)
        self.in_reset = False

    # ------------------------------------------------------------ requests

    def info(self, win, copies, primary=None, **fields):
        if primary is None:
            primary = min(e for e in range(self.engines) if copies >> e & 1) if copies else 0
        info = {name: self.rng.getrandbits(width) for name, width in self.layout.info}
        info.update({"win": win, "copies": copies, "primary": primary, "carry": 0})
        info.update(fields)
        return info

    def launch(self, win, copies, primary=None, **fields):
        self.next["launch"] = self.info(win, copies, primary, **fields)
        return self.next["launch"]

    def result(self, engine, win, payload):
        self.next["results"][engine] = (win, payload)

    def drop(self, engine, win):
        self.next["drop"] = (engine, win)

    def retire(self, mask):
        self.next["retire"] = mask

    async def wait_final(self, win, limit=40):
        for _ in range(limit):
            out = await self.step()
            if out["final_valid"] and out["final"]["info"]["win"] == win:
                return out
        raise AssertionError(f"no final result for window {win}")

    async def wait_outcome(self, win, limit=12):
        """The final result or the requeue of a window, or None when neither
        comes within limit edges."""
        for _ in range(limit):
            out = await self.step()
            if out_window(out) == win:
                return out
        return None

    async def expect_no_final(self, cycles=20):
        for _ in range(cycles):
            out = await self.step()
            assert not out["final_valid"], "unexpected final result"


async def new_bench(dut, seed=1):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


def copies_mask(*engines):
    mask = 0
    for e in engines:
        mask |= 1 << e
    return mask


async def run_window(bench, win, engines, payloads, primary=None, gap=1, **fields):
    """Launches a window on engines, delivers one payload per engine (None
    for no result), waits for its final result."""
    bench.launch(win, copies_mask(*engines), primary, **fields)
    await bench.step()
    for _ in range(gap):
        await bench.step()
    for engine, payload in zip(engines, payloads):
        if payload is not None:
            bench.result(engine, win, payload)
    return await bench.wait_final(win)


def flags_of(out):
    return {name for name in FLAG_NAMES if out["final"]["flags"] & FLAG[name]}


# =============================================================================
# Directed tests
# =============================================================================

@cocotb.test()
async def test_two_copies_agree(dut):
    """Two equal copies: duplicated, the common result goes out."""
    bench = await new_bench(dut)
    good = random_payload(bench.rng, bench.layout, overflow_rate=0)
    out = await run_window(bench, 3, [0, 1], [good, good])
    assert flags_of(out) == {"duplicated"}
    assert out["final"]["data_mask"] == good.data_mask
    assert not out["last_err_valid"]
    await bench.flush()
    assert bench.model.retired == 0


@cocotb.test()
async def test_single_stage_mismatch(dut):
    """Each single-stage fault sets its error-buffer bit and the mismatch
    flag, and the primary copy is used on a tie of strikes."""
    bench = await new_bench(dut, seed=2)
    layout = bench.layout
    # one pair only, so that no engine meets a second partner
    pairs = [(0, 1), (1, 0)]
    for index, fault in enumerate(FAULTS):
        first, second = pairs[index % len(pairs)]
        good = random_payload(bench.rng, layout)
        bad = faulty(good, fault, bench.rng.randrange(1000), layout)
        win = index % WIN_ENTRIES
        engines = sorted((first, second))
        payloads = [good if e == first else bad for e in engines]
        out = await run_window(bench, win, engines, payloads, primary=first)
        assert "mismatch" in flags_of(out) and "duplicated" in flags_of(out)
        assert out["last_err_valid"]
        assert out["last_err"] & 0x7 == 1 << FAULT_STAGE[fault], fault
        await bench.flush()
        chosen = bench.chosen[-1][2]
        strikes = bench.model.partners
        dut._log.info("%s: engines %s chosen %s partners %s", fault, engines,
                      chosen, strikes)
    await bench.flush()
    assert bench.finals_checked == len(FAULTS)


@cocotb.test()
async def test_primary_on_tie(dut):
    """With equal strikes the primary copy is used, also when it is the
    higher engine."""
    bench = await new_bench(dut, seed=3)
    layout = bench.layout
    good = random_payload(bench.rng, layout)
    other = faulty(good, "data_mask", 3, layout)
    out = await run_window(bench, 0, [0, 1], [other, good], primary=1)
    assert out["final"]["data_mask"] == good.data_mask
    out = await run_window(bench, 1, [0, 1], [good, other], primary=0)
    assert out["final"]["data_mask"] == good.data_mask
    await bench.flush()


@cocotb.test()
async def test_three_copies(dut):
    """Three copies: agreement, each single-stage minority, and a split."""
    bench = await new_bench(dut, seed=4)
    if bench.engines < 3:
        return
    layout = bench.layout
    good = random_payload(bench.rng, layout)
    out = await run_window(bench, 0, [0, 1, 2], [good, good, good])
    assert flags_of(out) & {"voted", "mismatch", "duplicated"} == {
        "voted", "duplicated"}
    for index, fault in enumerate(FAULTS):
        minority = index % 3
        good = random_payload(bench.rng, layout)
        payloads = [faulty(good, fault, index * 7, layout) if k == minority else good
                    for k in range(3)]
        engines = [(index + k) % bench.engines for k in range(3)]
        engines = sorted(set(engines))
        if len(engines) < 3:
            engines = [0, 1, 2]
        primary = engines[minority]
        out = await run_window(bench, 1 + index, engines, payloads, primary=primary)
        assert {"voted", "duplicated", "mismatch"} <= flags_of(out)
        assert out["final"]["data_mask"] == good.data_mask
        assert out["last_err"] & 0x7 == 1 << FAULT_STAGE[fault]
        assert out["last_err"] >> 16 & 1
        await bench.flush()
        # a second outvote would retire the engine
        await bench.core_reset()
    # every engine disagrees at the peel stage: no majority, nobody outvoted,
    # and the copy with fewest strikes (the primary on a tie) is used
    good = random_payload(bench.rng, layout)
    payloads = [good, faulty(good, "data_mask", 1, layout),
                faulty(good, "data_mask", 2, layout)]
    out = await run_window(bench, 9, [0, 1, 2], payloads, primary=2)
    assert "mismatch" in flags_of(out)
    assert out["final"]["data_mask"] == payloads[2].data_mask
    await bench.flush()
    assert bench.model.lone == [0] * bench.engines
    # a minority at one stage and no majority at another: still nobody is
    # outvoted
    good = random_payload(bench.rng, layout)
    payloads = [good, faulty(good, "data_mask", 1, layout),
                faulty(faulty(good, "data_mask", 2, layout), "grow", 0, layout)]
    out = await run_window(bench, 10, [0, 1, 2], payloads, primary=2)
    assert out["final"]["data_mask"] == payloads[2].data_mask
    assert out["last_err"] & 0x7 == 0b101
    await bench.flush()
    assert bench.model.lone == [0] * bench.engines
    dut._log.info("retirements %s", bench.model.retirements)


@cocotb.test()
async def test_outvoted_twice(dut):
    """An engine outvoted twice is retired, and never chosen again."""
    bench = await new_bench(dut, seed=5)
    if bench.engines < 4:
        return
    layout = bench.layout
    for index in range(2):
        good = random_payload(bench.rng, layout)
        payloads = [good, good, faulty(good, "fuse", index, layout)]
        await run_window(bench, index, [0, 1, 3], payloads, primary=3)
    await bench.flush()
    assert bench.model.retired == 1 << 3
    assert int(dut.retired_o.value) == 1 << 3
    # a late result of the retired engine is ignored
    good = random_payload(bench.rng, layout)
    out = await run_window(bench, 5, [1, 2, 3], [good, good, random_payload(bench.rng, layout)])
    assert flags_of(out) & {"voted", "duplicated"} == {"duplicated"}
    await bench.flush()


@cocotb.test()
async def test_partner_and_outvote(dut):
    """E1 mismatches E2 and is then outvoted by E0 and E3: two windows with
    different partners retire it at the vote. The same holds with the vote
    first, and an abort with one partner retires nobody."""
    bench = await new_bench(dut, seed=11)
    if bench.engines < 4:
        return
    layout = bench.layout
    good = random_payload(bench.rng, layout)
    await run_window(bench, 0, [1, 2], [faulty(good, "peel_sig", 1, layout), good],
                     primary=1)
    await bench.flush()
    assert bench.model.retired == 0
    good = random_payload(bench.rng, layout)
    out = await run_window(bench, 1, [0, 1, 3],
                           [good, faulty(good, "peel_sig", 2, layout), good], primary=1)
    assert out["final"]["data_mask"] == good.data_mask
    await bench.flush()
    assert bench.model.retired == 1 << 1
    assert int(dut.retired_o.value) == 1 << 1

    await bench.core_reset()
    good = random_payload(bench.rng, layout)
    await run_window(bench, 2, [0, 2, 3],
                     [good, faulty(good, "grow", 4, layout), good], primary=2)
    await bench.flush()
    assert bench.model.retired == 0
    good = random_payload(bench.rng, layout)
    await run_window(bench, 3, [0, 2], [good, faulty(good, "fuse", 5, layout)],
                     primary=0)
    await bench.flush()
    assert bench.model.retired == 1 << 2
    assert int(dut.retired_o.value) == 1 << 2

    await bench.core_reset()
    good = random_payload(bench.rng, layout)
    await run_window(bench, 4, [1, 3], [good, faulty(good, "data_mask", 6, layout)],
                     primary=1)
    await run_window(bench, 5, [0, 3], [good, aborted_payload(bench.rng, layout)],
                     primary=0)
    await bench.flush()
    assert bench.model.retired == 0
    assert int(dut.retired_o.value) == 0


@cocotb.test()
async def test_aborted_copies(dut):
    """An aborted copy is a strike of its engine, a window with only aborted
    copies is not decoded, and two aborts retire the engine."""
    bench = await new_bench(dut, seed=6)
    layout = bench.layout
    good = random_payload(bench.rng, layout)
    out = await run_window(bench, 0, [0, 1], [good, aborted_payload(bench.rng, layout)])
    assert "not_decoded" not in flags_of(out) and "duplicated" not in flags_of(out)
    assert out["final"]["data_mask"] == good.data_mask
    out = await run_window(bench, 1, [1], [aborted_payload(bench.rng, layout)])
    assert "not_decoded" in flags_of(out)
    assert out["final"]["data_mask"] == 0 and out["final"]["cross_hi"] == 0
    await bench.flush()
    if bench.engines >= 3:
        assert bench.model.retired == 1 << 1
    else:
        assert bench.model.retired == 0
    assert int(dut.retired_o.value) == bench.model.retired


@cocotb.test()
async def test_backstop_copies(dut):
    """A copy with the backstop and aborted bits is lost: never compared,
    its masks never used, one lone strike for its engine. Alone it leaves
    the window not decoded, and with a usable partner the partner's copy
    goes out without the duplicated flag. A second backstop retires the
    engine."""
    bench = await new_bench(dut, seed=12)
    layout = bench.layout

    # sole copy, released not decoded with empty masks
    lost = backstop_payload(bench.rng, layout)
    out = await run_window(bench, 0, [1], [lost])
    assert flags_of(out) == {"not_decoded"}
    assert not out["requeue_valid"]
    assert (out["final"]["data_mask"], out["final"]["cross_lo"],
            out["final"]["cross_hi"]) == (0, 0, 0)
    assert out["stat_not_decoded"] and not out["stat_duplicated"]
    assert not out["last_err_valid"]
    await bench.flush()
    assert bench.model.lone[1] == 1
    assert bench.model.partners == [0] * bench.engines
    assert bench.model.retired == 0

    # the primary copy is lost and its clean partner is used
    last = bench.engines - 1
    before = list(bench.model.lone)
    good = random_payload(bench.rng, layout)
    lost = backstop_payload(bench.rng, layout)
    out = await run_window(bench, 1, [0, last], [lost, good], primary=0)
    assert "duplicated" not in flags_of(out)
    assert "mismatch" not in flags_of(out) and not out["last_err_valid"]
    assert "not_decoded" not in flags_of(out)
    assert (out["final"]["data_mask"], out["final"]["cross_lo"],
            out["final"]["cross_hi"]) == good.masks()
    await bench.flush()
    assert bench.model.lone[0] == before[0] + 1
    assert bench.model.lone[last] == before[last]
    assert bench.model.partners == [0] * bench.engines

    if bench.engines >= 4:
        # two clean copies of three are compared, not voted
        good = random_payload(bench.rng, layout)
        lost = backstop_payload(bench.rng, layout)
        out = await run_window(bench, 2, [0, 2, 3], [good, good, lost],
                               primary=3)
        assert flags_of(out) == {"duplicated"}
        assert out["final"]["data_mask"] == good.data_mask
        await bench.flush()
        assert bench.model.lone[3] == 1

    # a second lone strike retires engine 1 where three engines remain
    partner = 0 if bench.engines == 2 else last
    good = random_payload(bench.rng, layout)
    lost = backstop_payload(bench.rng, layout)
    engines = sorted((1, partner))
    payloads = [lost if e == 1 else good for e in engines]
    out = await run_window(bench, 3, engines, payloads, primary=1)
    assert out["final"]["data_mask"] == good.data_mask
    await bench.flush()
    expected = 1 << 1 if bench.engines >= 3 else 0
    assert bench.model.retired & (1 << 1) == expected
    assert int(dut.retired_o.value) == bench.model.retired


@cocotb.test()
async def test_no_copy_launch(dut):
    """A window launched with no copy goes out at once, not decoded, with
    its carried flags."""
    bench = await new_bench(dut, seed=7)
    bench.launch(4, 0, carry=FLAG["aborted"])
    out = await bench.wait_final(4)
    assert flags_of(out) == {"not_decoded", "aborted"}
    await bench.flush()


@cocotb.test()
async def test_drop_and_relaunch(dut):
    """Dropped copies are ignored; a window with every copy dropped waits
    and is finished once after its relaunch."""
    bench = await new_bench(dut, seed=8)
    layout = bench.layout
    good = random_payload(bench.rng, layout)
    # one of two copies dropped: single result, no comparison
    bench.launch(2, copies_mask(0, 1))
    await bench.step()
    bench.drop(1, 2)
    await bench.step()
    bench.result(1, 2, aborted_payload(bench.rng, layout))
    bench.result(0, 2, good)
    out = await bench.wait_final(2)
    assert flags_of(out) == set() or flags_of(out) == {"overflow"}
    assert out["final"]["data_mask"] == good.data_mask
    # every copy dropped: no final, relaunch on other engines
    bench.launch(6, copies_mask(0, 1))
    await bench.step()
    bench.drop(0, 6)
    await bench.step()
    bench.drop(1, 6)
    await bench.step()
    bench.result(0, 6, aborted_payload(bench.rng, layout))
    await bench.step()
    bench.result(1, 6, aborted_payload(bench.rng, layout))
    await bench.expect_no_final(15)
    second = random_payload(bench.rng, layout)
    out = await run_window(bench, 6, [0, 1], [second, second])
    assert flags_of(out) & {"duplicated", "not_decoded"} == {"duplicated"}
    assert out["final"]["data_mask"] == second.data_mask
    # the drop of the last copy in the cycle of the relaunch
    bench.launch(7, copies_mask(0))
    await bench.step()
    bench.drop(0, 7)
    bench.launch(7, copies_mask(1))
    await bench.step()
    bench.result(0, 7, aborted_payload(bench.rng, layout))
    await bench.step()
    bench.result(1, 7, second)
    out = await bench.wait_final(7)
    assert out["final"]["data_mask"] == second.data_mask
    await bench.expect_no_final(10)
    await bench.flush()
    assert bench.finals_checked == 3


@cocotb.test()
async def test_interleaved_windows(dut):
    """Results of several windows arrive interleaved, all in one cycle."""
    bench = await new_bench(dut, seed=9)
    layout = bench.layout
    engines = bench.engines
    goods = {}
    for w in range(engines):
        goods[w] = random_payload(bench.rng, layout)
        bench.launch(w, copies_mask(w))
        await bench.step()
    for w in range(engines):
        bench.result(w, w, goods[w])
    await bench.step()
    seen = {}
    for _ in range(40):
        out = await bench.step()
        if out["final_valid"]:
            seen[out["final"]["info"]["win"]] = out["final"]["data_mask"]
    assert seen == {w: goods[w].data_mask for w in range(engines)}
    await bench.flush()


@cocotb.test()
async def test_strikes_removed_on_retirement(dut):
    """E0 is retired after mismatching E1 and E2. The strikes it left on E1
    and E2 are removed, so a later E1/E2 mismatch retires nobody."""
    bench = await new_bench(dut, seed=10)
    if bench.engines < 4:
        return
    layout = bench.layout
    good = random_payload(bench.rng, layout)
    await run_window(bench, 0, [0, 1], [faulty(good, "data_mask", 1, layout), good],
                     primary=1)
    good = random_payload(bench.rng, layout)
    await run_window(bench, 1, [0, 2], [faulty(good, "data_mask", 2, layout), good],
                     primary=2)
    await bench.flush()
    assert bench.model.retired == 1 << 0
    assert int(dut.retired_o.value) == 1
    good = random_payload(bench.rng, layout)
    out = await run_window(bench, 2, [1, 2], [good, faulty(good, "grow", 3, layout)],
                           primary=1)
    assert "mismatch" in flags_of(out)
    await bench.flush()
    assert bench.model.retired == 1 << 0
    assert int(dut.retired_o.value) == 1


@cocotb.test()
async def test_preferred_copy_retired(dut):
    """The preferred copy's engine is retired by this very mismatch, so the
    other copy is used."""
    bench = await new_bench(dut, seed=16)
    if bench.engines < 4:
        return
    layout = bench.layout
    # E0 mismatches E2, and E1 takes a lone strike from an aborted copy
    good = random_payload(bench.rng, layout)
    await run_window(bench, 0, [0, 2], [good, faulty(good, "fuse", 1, layout)],
                     primary=0)
    good = random_payload(bench.rng, layout)
    await run_window(bench, 1, [1, 3], [aborted_payload(bench.rng, layout), good])
    await bench.flush()
    assert bench.model.partners[0] == 1 << 2 and bench.model.lone[1] == 1
    # one strike each, E0 is primary and preferred, but this mismatch gives
    # it a second partner and retires it
    good = random_payload(bench.rng, layout)
    out = await run_window(bench, 2, [0, 1], [faulty(good, "cross_hi", 2, layout), good],
                           primary=0)
    assert out["final"]["cross_hi"] == good.cross_hi
    await bench.flush()
    assert int(dut.retired_o.value) == 1


@cocotb.test()
async def test_two_enabled_engines(dut):
    """With two enabled engines nothing is retired, whatever the strikes."""
    bench = await new_bench(dut, seed=11)
    layout = bench.layout
    bench.eng_en = 0b11
    for index in range(8):
        good = random_payload(bench.rng, layout)
        payloads = [good, faulty(good, FAULTS[index % 6], index, layout)]
        if index % 3 == 2:
            payloads = [aborted_payload(bench.rng, layout), good]
        await run_window(bench, index, [0, 1], payloads, primary=index % 2)
    await bench.flush()
    assert bench.model.retired == 0 and int(dut.retired_o.value) == 0


@cocotb.test()
async def test_last_enabled_engine(dut):
    """Software retirement of every enabled engine keeps the lowest one."""
    bench = await new_bench(dut, seed=12)
    bench.eng_en = bench.full & ~1
    bench.retire(bench.full)
    await bench.run(4)
    await bench.flush()
    # engine 0 is disabled, so engine 1 is the last enabled one
    assert bench.model.retired == bench.full & ~0b10
    assert int(dut.retired_o.value) == bench.full & ~0b10


@cocotb.test()
async def test_software_and_checker_retirement(dut):
    """Software retirement of the engine the checker retires in the same
    cycle gives one retirement, counted once. A software retirement of a
    copy in flight removes that copy from the comparison."""
    bench = await new_bench(dut, seed=13)
    if bench.engines < 4:
        return
    layout = bench.layout
    good = random_payload(bench.rng, layout)
    await run_window(bench, 0, [0, 3], [good, faulty(good, "data_mask", 4, layout)],
                     primary=0)
    good = random_payload(bench.rng, layout)
    # second mismatch of E3 with another partner, and software retires E3 so
    # that both act at the decision edge
    bench.launch(1, copies_mask(1, 3), primary=1)
    await bench.step()
    bench.result(1, 1, good)
    bench.result(3, 1, faulty(good, "data_mask", 5, layout))
    await bench.step()
    # complete at the next edge, picked one edge later, decided 3 edges after
    await bench.run(2)
    bench.retire(1 << 3)
    await bench.step()
    pulses = 0
    for _ in range(10):
        out = await bench.step()
        pulses += out["stat_retired"]
    await bench.flush()
    assert int(dut.retired_o.value) == 1 << 3
    assert pulses == 1
    assert len(bench.model.retirements) == 1

    # the checker retires E3 while software retires E2 in the same edge
    await bench.core_reset()
    good = random_payload(bench.rng, layout)
    await run_window(bench, 0, [0, 3], [good, faulty(good, "cross_lo", 4, layout)],
                     primary=0)
    good = random_payload(bench.rng, layout)
    bench.launch(1, copies_mask(1, 3), primary=3)
    await bench.step()
    bench.result(1, 1, good)
    bench.result(3, 1, faulty(good, "cross_hi", 5, layout))
    await bench.step()
    await bench.run(2)
    bench.retire(1 << 2)
    await bench.step()
    pulses = 0
    final = None
    for _ in range(10):
        out = await bench.step()
        pulses += out["stat_retired"]
        if out["final_valid"]:
            final = out
    await bench.flush()
    assert int(dut.retired_o.value) == (1 << 3) | (1 << 2)
    assert pulses == 1
    assert final["final"]["cross_hi"] == good.cross_hi
    assert bench.model.retirements[-1][1:] == ((1 << 3) | (1 << 2), 3)


@cocotb.test()
async def test_retired_engine_result(dut):
    """A result that arrives once its engine shows as retired is ignored, so
    a window whose only copy ran there waits for its relaunch. A result in
    the cycle of the retirement itself is still taken, and the window is
    sent back to the scheduler when the retirement reaches the verdict."""
    bench = await new_bench(dut, seed=15)
    layout = bench.layout
    top = bench.engines - 1
    good = random_payload(bench.rng, layout)
    # software retirement at edge T acts at T + 1; the result comes at T + 2
    bench.launch(4, copies_mask(top))
    await bench.step()
    bench.retire(1 << top)
    await bench.step()
    await bench.step()
    assert int(dut.retired_o.value) >> top & 1
    bench.result(top, 4, good)
    await bench.expect_no_final(12)
    out = await run_window(bench, 4, [0], [good])
    assert out["final"]["data_mask"] == good.data_mask
    await bench.core_reset()
    # the result lands in the same edge as the retirement
    bench.launch(5, copies_mask(top))
    await bench.step()
    bench.retire(1 << top)
    await bench.step()
    bench.result(top, 5, good)
    out = await bench.wait_outcome(5)
    assert out is not None and out["requeue_valid"], "window not sent back"
    out = await run_window(bench, 5, [0], [good])
    assert out["final"]["data_mask"] == good.data_mask
    await bench.flush()


@cocotb.test()
async def test_retire_sole_copy_offsets(dut):
    """Software retirement of the engine of a sole copy from three edges
    before its result to three edges after. The result is taken up to the
    edge after the retirement request, which is the rule the scheduler
    counts copies by. A result taken early enough is used, and one that
    the retirement reaches before the verdict sends the window back to the
    scheduler. A later result is ignored and no outcome comes. Every window
    is decoded, by its own copy or by its relaunch."""
    bench = await new_bench(dut, seed=16)
    layout = bench.layout
    top = bench.engines - 1
    for offset in range(-3, 4):
        good = random_payload(bench.rng, layout)
        win = 6 + offset
        bench.launch(win, copies_mask(top))
        await bench.step()
        await bench.step()
        for edge in range(min(0, offset), max(0, offset) + 1):
            if edge == 0:
                bench.retire(1 << top)
            if edge == offset:
                bench.result(top, win, good)
            await bench.step()
        out = await bench.wait_outcome(win)
        if out is not None and out["final_valid"]:
            dut._log.info("offset %d: flags %s", offset, sorted(flags_of(out)))
            assert "not_decoded" not in flags_of(out)
            assert out["final"]["data_mask"] == good.data_mask
        else:
            assert (out is not None) == (offset <= 1), f"offset {offset}: {out}"
            out = await run_window(bench, win, [0], [good])
            assert out["final"]["data_mask"] == good.data_mask
            dut._log.info("offset %d: relaunched", offset)
        await bench.flush()
        assert int(dut.retired_o.value) >> top & 1
        await bench.core_reset()


# =============================================================================
# Stuck engine
# =============================================================================

async def stuck_engine_run(bench, stuck, schedule, windows):
    """Runs windows on pairs from schedule; the stuck engine returns a data
    mask with one bit stuck and the same peel signature. Returns the window
    count at retirement."""
    layout = bench.layout
    first_trusted = None
    retired_at = None
    for index in range(windows):
        pair = schedule[index % len(schedule)]
        good = random_payload(bench.rng, layout)
        bad = replace(good, data_mask=good.data_mask | 1 << 5)
        if bad == good:
            bad = replace(good, data_mask=good.data_mask & ~(1 << 5))
        retired = int(bench.dut.retired_o.value)
        engines = [e for e in sorted(pair) if not retired >> e & 1]
        payloads = [bad if e == stuck else good for e in engines]
        primary = stuck if stuck in engines else engines[0]
        strikes = [popcount(p) + lone for p, lone in
                   zip(bench.model.partners, bench.model.lone)]
        out = await run_window(bench, index % WIN_ENTRIES, engines, payloads,
                               primary=primary)
        await bench.flush()
        if "mismatch" in flags_of(out) and first_trusted is None:
            partner = [e for e in engines if e != stuck][0]
            if strikes[partner] < strikes[stuck]:
                first_trusted = index
        if first_trusted is not None:
            assert out["final"]["data_mask"] == good.data_mask, (
                f"window {index}: stuck copy used")
        if retired_at is None and int(bench.dut.retired_o.value) >> stuck & 1:
            retired_at = index + 1
    return retired_at


@cocotb.test()
async def test_stuck_engine(dut):
    """A stuck data-mask bit in one engine is located and retired when it
    meets two different partners, and its copies are not used after that."""
    bench = await new_bench(dut, seed=14)
    engines = bench.engines
    if engines < 3:
        return
    stuck = engines - 1
    # pairing that changes partners every window, as the scheduler's
    # epoch-indexed schedule does
    schedule = []
    for shift in range(1, engines):
        for e in range(engines):
            partner = (e + shift) % engines
            if e < partner:
                schedule.append((e, partner))
    schedule = [pair for pair in schedule if stuck in pair] + \
        [pair for pair in schedule if stuck not in pair]
    retired_at = await stuck_engine_run(bench, stuck, schedule, 12)
    dut._log.info("stuck engine %d retired after %s windows", stuck, retired_at)
    assert retired_at is not None and retired_at <= 4
    assert int(dut.retired_o.value) == 1 << stuck


# =============================================================================
# Random traffic
# =============================================================================

class Traffic:
    """Scheduler and engine pool around the checker: launches windows on
    idle engines, delivers results after random delays, drops copies,
    relaunches windows left with no copy, withdraws copies of retired
    engines, pulses software retirement and changes engine enables."""

    def __init__(self, bench, stuck=None, fault_rate=0.05, drop_rate=0.01,
                 abort_rate=0.03, retire_rate=0.0, enable_rate=0.0,
                 launch_rate=0.3):
        self.bench = bench
        self.rng = bench.rng
        self.n = bench.engines
        self.stuck = stuck
        self.fault_rate = fault_rate
        self.drop_rate = drop_rate
        self.abort_rate = abort_rate
        self.retire_rate = retire_rate
        self.enable_rate = enable_rate
        self.launch_rate = launch_rate
        self.reset_state()

    def reset_state(self):
        # engine: None or dict(win, due, payload, dropped)
        self.engine = [None] * self.n
        # window: None (free), or dict(copies, live, delivered, golden)
        self.window = [None] * WIN_ENTRIES
        self.relaunch = deque()
        self.launched = 0
        self.stuck_launches = 0

    def retired_now(self):
        return int(self.bench.dut.retired_o.value)

    def plan(self, drain=False):
        bench = self.bench
        rng = self.rng
        retired = self.retired_now()
        edge = bench.edge_count

        # results due
        for e in range(self.n):
            job = self.engine[e]
            if job is None or job["due"] > edge + 1:
                continue
            bench.result(e, job["win"], job["payload"])
            win = self.window[job["win"]]
            counted = not job["dropped"] and not retired >> e & 1
            if win is not None and job["launch"] == win["launch"]:
                win["live"] &= ~(1 << e)
                if counted:
                    win["delivered"] = True
            self.engine[e] = None

        # copies of retired engines are withdrawn
        dropped = False
        for e in range(self.n):
            job = self.engine[e]
            if job is not None and retired >> e & 1 and not job["dropped"]:
                if dropped:
                    continue
                bench.drop(e, job["win"])
                self.withdraw(e, job)
                dropped = True

        # preemption of a copy
        if not dropped and rng.random() < self.drop_rate:
            running = [e for e in range(self.n) if self.engine[e] is not None
                       and not self.engine[e]["dropped"]
                       and self.engine[e]["due"] > edge + 1]
            if running:
                e = rng.choice(running)
                bench.drop(e, self.engine[e]["win"])
                self.withdraw(e, self.engine[e])

        # finished windows free their entries
        for w in range(WIN_ENTRIES):
            win = self.window[w]
            if (win is not None and win["live"] == 0 and not win["delivered"]
                    and win["copies"] and w not in self.relaunch and not win["final"]):
                self.relaunch.append(w)

        if drain and not self.relaunch:
            return
        if rng.random() >= self.launch_rate and not drain:
            return
        idle = [e for e in range(self.n) if self.engine[e] is None
                and not retired >> e & 1 and bench.eng_en >> e & 1]
        if self.relaunch:
            w = self.relaunch[0]
            # with every usable engine retired the window goes out not
            # decoded, as it would at its deadline
            stranded = drain and not idle and not any(self.engine)
            if not idle and not stranded:
                return
            self.relaunch.popleft()
        else:
            free = [w for w in range(WIN_ENTRIES) if self.window[w] is None]
            if not free:
                return
            w = rng.choice(free)
        count = rng.choice([0, 1, 2, 2, 3, 3]) if not self.window[w] else rng.choice([1, 2, 3])
        count = min(count, len(idle))
        copies = rng.sample(idle, count)
        mask = copies_mask(*copies)
        primary = rng.choice(copies) if copies else 0
        carry = rng.choice([0, 0, 0, FLAG["aborted"], FLAG["mismatch"]])
        info = bench.launch(w, mask, primary, carry=carry)
        self.launched += 1
        if self.stuck is not None and mask >> self.stuck & 1:
            self.stuck_launches += 1
        golden = self.window[w]["golden"] if self.window[w] else random_payload(rng, bench.layout)
        self.window[w] = {"copies": mask, "live": mask, "delivered": False,
                          "golden": golden, "final": False, "launch": self.launched,
                          "info": info}
        for e in copies:
            payload = golden
            if e == self.stuck:
                payload = replace(golden, data_mask=golden.data_mask ^ 1 << 3)
            elif rng.random() < self.fault_rate:
                payload = faulty(golden, rng.choice(FAULTS), rng.randrange(500), bench.layout)
            if rng.random() < self.abort_rate:
                payload = aborted_payload(rng, bench.layout)
            self.engine[e] = {"win": w, "due": edge + 2 + rng.randrange(2, 30),
                              "payload": payload, "dropped": False,
                              "launch": self.launched}

    def withdraw(self, e, job):
        job["dropped"] = True
        job["payload"] = aborted_payload(self.rng, self.bench.layout)
        job["due"] = self.bench.edge_count + 2 + self.rng.randrange(1, 16)
        win = self.window[job["win"]]
        if win is not None and job["launch"] == win["launch"]:
            win["live"] &= ~(1 << e)

    def registers(self):
        bench = self.bench
        rng = self.rng
        if rng.random() < self.retire_rate:
            bench.retire(1 << rng.randrange(self.n))
        if rng.random() < self.enable_rate:
            bench.eng_en = rng.randrange(1, bench.full + 1)

    def observe(self, out):
        if out["requeue_valid"]:
            # sent back by the checker, relaunched like a window with no copy
            w = out["requeue_win"]
            assert self.window[w] is not None, f"requeue of free window {w}"
            self.window[w]["delivered"] = False
        if out["final_valid"]:
            w = out["final"]["info"]["win"]
            assert self.window[w] is not None, f"final result of free window {w}"
            assert not self.window[w]["final"], f"second final result for window {w}"
            self.window[w] = None

    async def run(self, cycles):
        for _ in range(cycles):
            self.plan()
            self.registers()
            self.observe(await self.bench.step())

    async def drain(self, limit=2000):
        self.bench.eng_en = self.bench.full
        for _ in range(limit):
            busy = any(self.window) or any(self.engine)
            if not busy:
                break
            self.plan(drain=True)
            self.observe(await self.bench.step())
        assert not any(self.window), f"windows never finished: {self.window}"
        await self.bench.flush()


@cocotb.test()
async def test_random_traffic(dut):
    """Random launches, faults, aborts, drops and relaunches against the
    model."""
    bench = await new_bench(dut, seed=20)
    traffic = Traffic(bench, fault_rate=0.04, drop_rate=0.02, abort_rate=0.02)
    await traffic.run(3000)
    await traffic.drain()
    dut._log.info("%d launches, %d finals checked, retirements %s",
                  traffic.launched, bench.finals_checked, bench.model.retirements)
    assert bench.finals_checked > 100


@cocotb.test()
async def test_random_registers(dut):
    """Random traffic with software retirement and engine enables."""
    bench = await new_bench(dut, seed=21)
    traffic = Traffic(bench, fault_rate=0.05, drop_rate=0.02, abort_rate=0.02,
                      retire_rate=0.002, enable_rate=0.003)
    await traffic.run(3000)
    await traffic.drain()
    dut._log.info("%d finals checked, retirements %s", bench.finals_checked,
                  bench.model.retirements)
    assert bench.finals_checked > 100


@cocotb.test()
async def test_random_stuck_engine(dut):
    """Random traffic with one stuck engine: it is retired within a few
    windows and its copy is never used once it has more strikes."""
    bench = await new_bench(dut, seed=22)
    if bench.engines < 3:
        return
    stuck = 1
    traffic = Traffic(bench, stuck=stuck, fault_rate=0.0, abort_rate=0.0,
                      drop_rate=0.005)
    for _ in range(3000):
        traffic.plan()
        traffic.observe(await bench.step())
        if int(dut.retired_o.value) >> stuck & 1:
            break
    dut._log.info("stuck engine retired after %d windows ran on it",
                  traffic.stuck_launches)
    assert int(dut.retired_o.value) >> stuck & 1
    assert traffic.stuck_launches <= 20
    await traffic.run(500)
    await traffic.drain()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A core reset in the middle of traffic clears every window and the
    retirement state, and traffic runs again right after it."""
    bench = await new_bench(dut, seed=23)
    traffic = Traffic(bench, fault_rate=0.1, abort_rate=0.05, drop_rate=0.02)
    for round_index in range(3):
        await traffic.run(400 + 97 * round_index)
        await bench.core_reset()
        traffic.reset_state()
    await traffic.run(600)
    await traffic.drain()
    assert bench.finals_checked > 20


# =============================================================================
# Builds
# =============================================================================

SOURCES = [str(sbq_runner.RTL / name) for name in
           ("sbq_pkg.sv", "sbq_ram_1r1w.sv", "sbq_checker_verdict.sv",
            "sbq_checker.sv")] + \
    [str(sbq_runner.TB / "sbq_checker_tb.sv")]


def run_build(build_name, d_max, engines, testcase=None, seed=1):
    sbq_runner.run(
        "sbq_checker_tb", SOURCES, "test_checker", build_name,
        parameters={"DMax": d_max, "NumEngines": engines},
        testcase=testcase, seed=seed,
        extra_env={"SBQ_DMAX": str(d_max), "SBQ_ENGINES": str(engines)})


# Random initial state: the random tests run again on the same build with
# other Verilator seeds.
RANDOM_STATE_TESTS = ["test_random_traffic", "test_reset_mid_traffic"]


def run_seeds(build_name, d_max, engines):
    run_build(build_name, d_max, engines)
    for seed in (2, 3):
        run_build(build_name, d_max, engines, testcase=RANDOM_STATE_TESTS,
                  seed=seed)


def test_checker_engines4():
    run_seeds("checker_d11_e4", 11, 4)


def test_checker_engines2():
    run_build("checker_d5_e2", 5, 2)


def test_checker_engines3():
    run_build("checker_d3_e3", 3, 3)


def test_checker_engines8():
    run_build("checker_d17_e8", 17, 8)
