# =============================================================================
# test_record.py : frame and release timer bench
# =============================================================================

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

RTL = Path(__file__).resolve().parents[2] / "rtl"

CYCLE_W = 32
SPACING_LEAD = 2
# cycle watchdog of every wait in this bench
WATCHDOG_CYCLES = 5000


# -----------------------------------------------------------------------------
# build configuration, as the package derives it
# -----------------------------------------------------------------------------

def clog2(value):
    return 1 if value <= 1 else (value - 1).bit_length()


def ceil64(bits):
    return (bits + 63) // 64


def record_beats_at(d):
    return 2 + 2 * (1 + ceil64(d * d)) + 2 * (1 + ceil64(d * d) + 2 * ceil64((d * d - 1) // 2))


class Cfg:
    def __init__(self, d_max, engines):
        self.d_max = d_max
        self.engines = engines
        self.half = (d_max + 1) // 2
        self.vpl = ((d_max + 1) ** 2 + 1) // 2
        self.dq_bits = d_max * d_max
        self.win_w = clog2(16)
        self.rel_w = clog2(8)
        self.eng_w = clog2(engines)
        self.r_max = record_beats_at(d_max)
        # least distance of two release cycles that the spacing answer keeps
        self.rel_gap = max(self.r_max, 8 * d_max + 28)


# -----------------------------------------------------------------------------
# packed structs, first field most significant
# -----------------------------------------------------------------------------

def pack(fields):
    value = 0
    for width, field in fields:
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def flags_bits(flags):
    # aborted, mismatch, voted, duplicated, not_decoded, overflow
    order = ["aborted", "mismatch", "voted", "duplicated", "not_decoded", "overflow"]
    return pack([(1, flags.get(name, 0)) for name in order])


def epoch_bits(cfg, epoch):
    return pack([
        (cfg.rel_w, epoch["rel"]), (CYCLE_W, epoch["release_cycle"]), (48, epoch["stamp"]),
        (15, epoch["round"]), (1, epoch["final"]), (1, epoch["aborted"]), (5, epoch["d"]),
        (16, epoch["epoch"]), (3, epoch["sections"]),
    ])


def final_bits(cfg, win):
    info = pack([
        (cfg.win_w, win["win"]), (1, win["basis"]), (2, win["kind"]), (cfg.rel_w, win["rel"]),
        (2, win["section"]), (15, win["first"]), (15, win["last"]), (5, win["d"]),
        (16, win["limit"]), (CYCLE_W, 0), (6, 0), (1, 0), (cfg.win_w, 0), (1, 0),
        (cfg.win_w, 0), (cfg.engines, 1), (cfg.eng_w, 0),
    ])
    info_w = (cfg.win_w + 1 + 2 + cfg.rel_w + 2 + 15 + 15 + 5 + 16 + CYCLE_W + 6 + 1
              + cfg.win_w + 1 + cfg.win_w + cfg.engines + cfg.eng_w)
    return pack([
        (info_w, info), (6, flags_bits(win["flags"])), (cfg.dq_bits, win["data_mask"]),
        (cfg.vpl, win["cross_lo"]), (cfg.vpl, win["cross_hi"]),
    ])


# -----------------------------------------------------------------------------
# record encoder written from the interface specification
# -----------------------------------------------------------------------------

def plaquettes(d, basis):
    """(i, j) of a basis in raster order."""
    out = []
    for i in range(d + 1):
        for j in range(d + 1):
            if basis == 0 and (i + j) % 2 == 0 and 1 <= j <= d - 1:
                out.append((i, j))
            if basis == 1 and (i + j) % 2 == 1 and 1 <= i <= d - 1:
                out.append((i, j))
    return out


def bits_to_beats(bits):
    beats = [0] * ceil64(len(bits))
    for k, bit in enumerate(bits):
        beats[k // 64] |= bit << (k % 64)
    return beats


def data_bits(cfg, d, mask):
    return [(mask >> (r * cfg.d_max + c)) & 1 for r in range(d) for c in range(d)]


def cross_bits(cfg, d, basis, mask):
    return [(mask >> (i * cfg.half + (j >> 1))) & 1 for i, j in plaquettes(d, basis)]


def logical_flip(cfg, d, basis, mask):
    if basis == 0:
        return sum((mask >> (r * cfg.d_max)) & 1 for r in range(d)) & 1
    return sum((mask >> c) & 1 for c in range(d)) & 1


def encode_record(cfg, epoch, windows):
    flips = [0, 0]
    for win in windows:
        flips[win["basis"]] ^= logical_flip(cfg, epoch["d"], win["basis"], win["data_mask"])
    header = (epoch["round"] | epoch["final"] << 15 | epoch["sections"] << 16
              | epoch["d"] << 20 | epoch["aborted"] << 25 | epoch["epoch"] << 32)
    stamp = epoch["stamp"] | flips[0] << 48 | flips[1] << 49
    beats = [header, stamp]
    for win in sorted(windows, key=lambda w: w["section"]):
        flags = win["flags"]
        sec = (win["kind"] | win["basis"] << 2 | win["first"] << 3 | win["last"] << 18
               | flags.get("overflow", 0) << 33 | flags.get("not_decoded", 0) << 34
               | flags.get("duplicated", 0) << 35 | flags.get("voted", 0) << 36
               | flags.get("mismatch", 0) << 37 | flags.get("aborted", 0) << 38
               | win["limit"] << 39)
        beats.append(sec)
        beats += bits_to_beats(data_bits(cfg, epoch["d"], win["data_mask"]))
        if win["kind"] == 0:
            beats += bits_to_beats(cross_bits(cfg, epoch["d"], win["basis"], win["cross_lo"]))
            beats += bits_to_beats(cross_bits(cfg, epoch["d"], win["basis"], win["cross_hi"]))
    return beats, flips


def random_epoch(rng, cfg, rel, due, d, shape):
    """shape: 'full', 'first' (A only) or 'final' (F only)."""
    sections = 4 if shape == "full" else 2
    epoch = {"rel": rel, "release_cycle": due, "stamp": rng.getrandbits(48),
             "round": rng.getrandbits(15), "final": int(shape == "final"),
             "aborted": rng.getrandbits(1) if shape == "final" else 0, "d": d,
             "epoch": rng.getrandbits(16), "sections": sections}
    kinds = {"full": [(1, 0), (1, 1), (0, 2), (0, 3)], "first": [(0, 2), (0, 3)],
             "final": [(2, 0), (2, 1)]}[shape]
    windows = []
    for kind, section in kinds:
        basis = section & 1
        data = 0
        for r in range(d):
            for c in range(d):
                if rng.random() < 0.2:
                    data |= 1 << (r * cfg.d_max + c)
        lo = hi = 0
        if kind == 0:
            for i, j in plaquettes(d, basis):
                p = i * cfg.half + (j >> 1)
                lo |= (rng.random() < 0.3) << p
                hi |= (rng.random() < 0.3) << p
        flags = {name: rng.getrandbits(1) for name in
                 ["overflow", "not_decoded", "duplicated", "voted", "mismatch", "aborted"]}
        windows.append({"win": rng.randrange(16), "basis": basis, "kind": kind, "rel": rel,
                        "section": section, "first": rng.getrandbits(15),
                        "last": rng.getrandbits(15), "d": d, "limit": rng.getrandbits(16),
                        "flags": flags, "data_mask": data, "cross_lo": lo, "cross_hi": hi})
    return epoch, windows


# -----------------------------------------------------------------------------
# bench
# -----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.beats = []
        self.strobes = []
        self.late = 0
        self.overlaps = 0
        self.frees = []
        self.ready_pattern = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        for name in ["reserve_valid_i", "final_valid_i", "query_valid_i"]:
            getattr(dut, name).value = 0
        dut.reserve_i.value = 0
        dut.final_i.value = 0
        dut.query_time_i.value = 0
        dut.m_axis_tready_i.value = 1
        dut.rst_ni.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            cycle = int(dut.cycle_o.value)
            # a value written now is seen by the next rising edge, which also
            # samples this cycle's beat, so the written value is the one to pair
            ready = int(dut.m_axis_tready_i.value)
            if self.ready_pattern is not None:
                ready = self.ready_pattern(cycle)
                dut.m_axis_tready_i.value = ready
            if int(dut.flip_strobe_o.value):
                self.strobes.append((cycle, int(dut.flip_o.value)))
            if int(dut.late_o.value):
                self.late += 1
            if int(dut.overlap_o.value):
                self.overlaps += 1
            if int(dut.freed_o.value):
                self.frees.append(cycle)
            if int(dut.m_axis_tvalid_o.value) and ready:
                self.beats.append((cycle, int(dut.m_axis_tdata_o.value),
                                   int(dut.m_axis_tlast_o.value), int(dut.m_axis_tuser_o.value)))

    async def cycle(self):
        await FallingEdge(self.dut.clk_i)
        return int(self.dut.cycle_o.value)

    async def wait_free(self, limit=WATCHDOG_CYCLES):
        """A free release entry within the cycle watchdog."""
        for _ in range(limit):
            if int(self.dut.free_o.value):
                return
            await self.cycle()
        raise AssertionError(f"watchdog: no free release entry in {limit} cycles")

    async def reserve(self, epoch):
        dut = self.dut
        dut.reserve_valid_i.value = 1
        dut.reserve_i.value = epoch_bits(self.cfg, epoch)
        await FallingEdge(dut.clk_i)
        dut.reserve_valid_i.value = 0

    async def send_final(self, win):
        dut = self.dut
        dut.final_valid_i.value = 1
        dut.final_i.value = final_bits(self.cfg, win)
        await FallingEdge(dut.clk_i)
        dut.final_valid_i.value = 0

    def records(self):
        out = []
        current = None
        for cycle, data, last, user in self.beats:
            if user:
                current = {"start": cycle, "beats": [], "cycles": []}
            assert current is not None, f"beat outside a record at cycle {cycle}: " + str(
                [(c, u, l) for c, _, l, u in self.beats[:60]])
            current["beats"].append(data)
            current["cycles"].append(cycle)
            if last:
                out.append(current)
                current = None
        return out


async def run_epochs(dut, cfg, rng, plan, latency=400):
    """plan: list of (d, shape, gap) epochs reserved gap cycles apart."""
    bench = Bench(dut, cfg)
    await bench.start()
    expected = []
    for index, (d, shape, gap) in enumerate(plan):
        for _ in range(gap):
            await bench.cycle()
        await bench.wait_free()
        rel = int(dut.free_id_o.value)
        now = int(dut.cycle_o.value)
        epoch, windows = random_epoch(rng, cfg, rel, now + latency, d, shape)
        await bench.reserve(epoch)
        order = list(windows)
        rng.shuffle(order)
        for win in order:
            await bench.send_final(win)
        beats, flips = encode_record(cfg, epoch, windows)
        expected.append((epoch["release_cycle"], beats, flips))
    last_due = max(due for due, _, _ in expected)
    while int(dut.cycle_o.value) < last_due + 4 * cfg.r_max + 50:
        await bench.cycle()
    return bench, expected


def check_records(bench, expected, exact=True):
    records = bench.records()
    assert len(records) == len(expected), f"{len(records)} records, expected {len(expected)}"
    for record, (due, beats, flips) in zip(records, sorted(expected)):
        if exact:
            assert record["start"] == due, f"record started at {record['start']}, due {due}"
        if record["beats"] != beats:
            diff = [k for k in range(max(len(beats), len(record["beats"])))
                    if k >= len(beats) or k >= len(record["beats"])
                    or beats[k] != record["beats"][k]]
            raise AssertionError(
                f"record due {due}: {len(record['beats'])} beats, expected {len(beats)}, "
                f"first differing beat {diff[0]}: seen "
                f"{record['beats'][diff[0]] if diff[0] < len(record['beats']) else None:#x}, "
                f"expected {beats[diff[0]] if diff[0] < len(beats) else None:#x}")
    strobes = sorted(bench.strobes)
    assert strobes == sorted((due, flips[0] | flips[1] << 1) for due, _, flips in expected)
    # each entry is given back once, in the cycle after its last beat left
    ends = [cycle + 1 for cycle, _, last, _ in bench.beats if last]
    assert bench.frees == ends, f"entries freed at {bench.frees}, records ended at {ends}"


def check_back_to_back(bench, expected, ready=lambda cycle: 1):
    """Beats leave in the first ready cycles, and a waiting record follows
    the last beat of the record before it."""
    def idle_ready(first, last):
        return [c for c in range(first, last) if ready(c)]

    previous_last = None
    for record, due in zip(bench.records(), sorted(due for due, _, _ in expected)):
        cycles = record["cycles"]
        for a, b in zip(cycles, cycles[1:]):
            assert not idle_ready(a + 1, b), \
                f"record due {due}: no beat in ready cycles {idle_ready(a + 1, b)}"
        first = due if previous_last is None else max(due, previous_last + 1)
        assert not idle_ready(first, cycles[0]), \
            f"record due {due} starts at {cycles[0]}, ready from {idle_ready(first, cycles[0])[0]}"
        previous_last = cycles[-1]


@cocotb.test()
async def exact_release(dut):
    """Every record and strobe leaves exactly at its release cycle."""
    d_max = int(dut.DMax.value)
    cfg = Cfg(d_max, int(dut.NumEngines.value))
    rng = random.Random(11)
    distances = [d for d in (3, 5, 7, 9, 11, 13, 15, 17) if d <= d_max]
    plan = []
    for k in range(12):
        d = rng.choice(distances)
        shape = ["first", "full", "full", "final"][k % 4]
        plan.append((d, shape, cfg.r_max + rng.randrange(0, 40)))
    bench, expected = await run_epochs(dut, cfg, rng, plan)
    check_records(bench, expected)
    check_back_to_back(bench, expected)
    assert bench.late == 0
    assert bench.overlaps == 0, "overlap reported for spaced releases"
    assert int(dut.incomplete_o.value) == 0


@cocotb.test()
async def spaced_release(dut):
    """Full records at D_MAX due exactly R_MAX cycles apart leave back to back."""
    d_max = int(dut.DMax.value)
    cfg = Cfg(d_max, int(dut.NumEngines.value))
    rng = random.Random(31)
    bench = Bench(dut, cfg)
    await bench.start()
    base = int(dut.cycle_o.value) + 600
    expected = []
    for index in range(4):
        await bench.wait_free()
        rel = int(dut.free_id_o.value)
        epoch, windows = random_epoch(rng, cfg, rel, base + index * cfg.r_max, d_max, "full")
        await bench.reserve(epoch)
        for win in windows:
            await bench.send_final(win)
        beats, flips = encode_record(cfg, epoch, windows)
        assert len(beats) == cfg.r_max
        expected.append((epoch["release_cycle"], beats, flips))
    while int(dut.cycle_o.value) < base + 6 * cfg.r_max:
        await bench.cycle()
    check_records(bench, expected)
    check_back_to_back(bench, expected)
    assert bench.late == 0


@cocotb.test()
async def burst_newest_first(dut):
    """A record's sections wait only for records due no later. Every release
    entry holds a full record at D_MAX, due REL_GAP apart from the first,
    which is due one A section and one record of frame time after the last
    final result, with a few cycles to spare. The finals arrive back to
    back, newest record first, so a frame that packed in arrival order
    would finish the first record seven records late. Every record is
    complete and leaves on its cycle."""
    d_max = int(dut.DMax.value)
    cfg = Cfg(d_max, int(dut.NumEngines.value))
    rng = random.Random(41)
    bench = Bench(dut, cfg)
    await bench.start()
    entries = 8
    sections = 4
    a_section = 3 * d_max + 9
    base = int(dut.cycle_o.value) + entries * (sections + 4) + 2 * a_section + cfg.rel_gap
    expected = []
    finals = []
    for index in range(entries):
        await bench.wait_free()
        rel = int(dut.free_id_o.value)
        epoch, windows = random_epoch(rng, cfg, rel, base + index * cfg.rel_gap, d_max, "full")
        await bench.reserve(epoch)
        finals.append(windows)
        beats, flips = encode_record(cfg, epoch, windows)
        expected.append((epoch["release_cycle"], beats, flips))
    for windows in reversed(finals):
        for win in windows:
            await bench.send_final(win)
    if int(dut.cycle_o.value) > base - a_section - cfg.rel_gap - 8:
        raise AssertionError("stimulus: final results sent too late")
    while int(dut.cycle_o.value) < base + (entries + 2) * cfg.rel_gap:
        await bench.cycle()
    check_records(bench, expected)
    check_back_to_back(bench, expected)
    assert bench.late == 0
    assert int(dut.incomplete_o.value) == 0


@cocotb.test()
async def backpressure_late(dut):
    """A stalled sink delays records in order while strobes stay on time."""
    d_max = int(dut.DMax.value)
    cfg = Cfg(d_max, int(dut.NumEngines.value))
    rng = random.Random(23)
    d = min(11, d_max)
    bench = Bench(dut, cfg)
    await bench.start()
    stall_from = None
    expected = []
    for index in range(3):
        await bench.wait_free()
        rel = int(dut.free_id_o.value)
        now = int(dut.cycle_o.value)
        epoch, windows = random_epoch(rng, cfg, rel, now + 300 + index * cfg.rel_gap, d, "full")
        if stall_from is None:
            stall_from = epoch["release_cycle"] - 1
        await bench.reserve(epoch)
        for win in windows:
            await bench.send_final(win)
        beats, flips = encode_record(cfg, epoch, windows)
        expected.append((epoch["release_cycle"], beats, flips))
    def ready(cycle):
        return 0 if stall_from <= cycle < stall_from + 60 else int(cycle % 3 != 0)

    bench.ready_pattern = ready
    last_due = max(due for due, _, _ in expected)
    while int(dut.cycle_o.value) < last_due + 6 * cfg.r_max + 200:
        await bench.cycle()
    check_records(bench, expected, exact=False)
    check_back_to_back(bench, expected, ready)
    starts = [record["start"] for record in bench.records()]
    dues = sorted(due for due, _, _ in expected)
    assert starts[0] > dues[0], "the stalled record was not delayed"
    late = sum(start != due for start, due in zip(starts, dues))
    assert bench.late == late, f"late count {bench.late}, expected {late}"


@cocotb.test()
async def spacing_query(dut):
    """The spacing answer clears exactly REL_GAP cycles away from a pending release."""
    d_max = int(dut.DMax.value)
    cfg = Cfg(d_max, int(dut.NumEngines.value))
    rng = random.Random(5)
    bench = Bench(dut, cfg)
    await bench.start()
    now = await bench.cycle()
    due = now + 500
    epoch, _ = random_epoch(rng, cfg, int(dut.free_id_o.value), due, min(3, d_max), "first")
    await bench.reserve(epoch)
    answers = {}
    offsets = list(range(-cfg.rel_gap - 3, cfg.rel_gap + 4))
    pending = []
    for offset in offsets + [None] * SPACING_LEAD:
        if offset is not None:
            dut.query_valid_i.value = 1
            dut.query_time_i.value = due + offset
        else:
            dut.query_valid_i.value = 0
        pending.append(offset)
        await FallingEdge(dut.clk_i)
        if len(pending) >= SPACING_LEAD:
            asked = pending.pop(0)
            if asked is not None:
                answers[asked] = int(dut.query_ok_o.value)
    for offset in offsets:
        assert answers[offset] == int(abs(offset) >= cfg.rel_gap), f"offset {offset}"

    # a reservation in the query window itself is seen too
    now = await bench.cycle()
    dut.query_valid_i.value = 1
    dut.query_time_i.value = now + 900 + SPACING_LEAD
    epoch, _ = random_epoch(rng, cfg, int(dut.free_id_o.value), now + 901, min(3, d_max),
                            "first")
    dut.reserve_valid_i.value = 1
    dut.reserve_i.value = epoch_bits(cfg, epoch)
    await FallingEdge(dut.clk_i)
    dut.reserve_valid_i.value = 0
    dut.query_valid_i.value = 0
    await FallingEdge(dut.clk_i)
    assert int(dut.query_ok_o.value) == 0


@cocotb.test()
async def reset_mid_record(dut):
    """A core reset cuts a record, and the next one starts with its start beat."""
    d_max = int(dut.DMax.value)
    cfg = Cfg(d_max, int(dut.NumEngines.value))
    rng = random.Random(7)
    d = min(11, d_max)
    bench = Bench(dut, cfg)
    await bench.start()
    now = await bench.cycle()
    epoch, windows = random_epoch(rng, cfg, int(dut.free_id_o.value), now + 200, d, "full")
    await bench.reserve(epoch)
    for win in windows:
        await bench.send_final(win)
    while int(dut.cycle_o.value) < epoch["release_cycle"] + 3:
        await bench.cycle()
    dut.rst_ni.value = 0
    await bench.cycle()
    assert int(dut.m_axis_tvalid_o.value) == 0
    dut.rst_ni.value = 1
    bench.beats.clear()
    bench.strobes.clear()
    bench.frees.clear()
    now = await bench.cycle()
    epoch, windows = random_epoch(rng, cfg, int(dut.free_id_o.value), now + 200, d, "first")
    await bench.reserve(epoch)
    for win in windows:
        await bench.send_final(win)
    while int(dut.cycle_o.value) < epoch["release_cycle"] + 2 * cfg.r_max:
        await bench.cycle()
    beats, flips = encode_record(cfg, epoch, windows)
    check_records(bench, [(epoch["release_cycle"], beats, flips)])


# -----------------------------------------------------------------------------
# builds
# -----------------------------------------------------------------------------

def _run(d_max, engines, testcase=None):
    import sbq_runner
    sources = [str(RTL / name) for name in
               ["sbq_pkg.sv", "sbq_ram_1r1w.sv", "sbq_frame.sv", "sbq_release.sv"]]
    sources.append(str(Path(__file__).resolve().parents[1] / "tb" / "sbq_record_tb.sv"))
    sbq_runner.run("sbq_record_tb", sources, "test_record", f"record_d{d_max}_n{engines}",
                   parameters={"DMax": d_max, "NumEngines": engines}, testcase=testcase)


def test_record_d11():
    _run(11, 4)


def test_record_d3():
    _run(3, 2)


def test_record_d17():
    _run(17, 4, testcase=["exact_release"])
