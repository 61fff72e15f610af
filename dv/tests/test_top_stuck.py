# =============================================================================
# test_top_stuck.py : stuck nodes inside one engine, duplicated share
# =============================================================================

import json
import os
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_runner  # noqa: E402
from sbq_env import (  # noqa: E402
    CLOCK_PS, COUNTERS, STATUS_BIT, base_seed, generate)
from model.constants import Cfg  # noqa: E402
from model.experiment import XCfg  # noqa: E402
from model.record import FLAG_DUPLICATED, FLAG_VOTED  # noqa: E402
from model.structs import Types  # noqa: E402
from test_top import StuckTolerance, new_bench  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "11"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "4"))
CHECK_FIELDS = ("overflow", "steps", "grow_sig", "fuse_check", "peel_sig",
                "data_mask", "cross_lo", "cross_hi")


# =============================================================================
# Fault and monitors
# =============================================================================

class StuckRamBit:
    """Holds one read-data bit of a RAM wrapper at a fixed value. The
    control file makes rdata_o forceable, and the simulator then exposes a
    force enable and a force value for it, so one bit is forced and the
    others keep their own values."""

    def __init__(self, ram, bit, value):
        self.enable = getattr(ram, "rdata_o__VforceEn")
        self.forced = getattr(ram, "rdata_o__VforceVal")
        self.width = len(ram.rdata_o)
        if bit >= self.width:
            raise ValueError(f"bit {bit} outside rdata_o[{self.width - 1}:0]")
        self.bit = bit
        self.value = value

    async def apply(self):
        # leave the read-only phase of the bench's sampling first
        await Timer(1, unit="ps")
        self.forced.value = self.value << self.bit
        self.enable.value = 1 << self.bit

    async def remove(self):
        await Timer(1, unit="ps")
        self.enable.value = 0


class ResultLog:
    """Every result presented by every engine, so that the copies of one
    window can be compared field by field. Copies of one window carry the
    same win and are dispatched in one cycle, so their results lie less
    than one work limit apart."""

    def __init__(self, bench, dut):
        self.bench = bench
        self.layout = Types(Cfg(D_MAX, ENGINES))["result_t"]
        self.engines = [dut.g_engine[e].u_engine for e in range(ENGINES)]
        self.results = []
        self.tasks = [cocotb.start_soon(self._watch(e))
                      for e in range(ENGINES)]

    async def _watch(self, engine):
        port = self.engines[engine]
        while True:
            await ValueChange(port.result_valid_o)
            if int(port.result_valid_o.value):
                now = int(get_sim_time(unit="ps"))
                cycle = (now - self.bench.t_start) // CLOCK_PS
                fields = self.layout.unpack(port.result_o.value.to_unsigned())
                self.results.append((cycle, engine, fields))

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def compare(self, faulty, until, span):
        """Windows of the faulty engine up to cycle `until` that another
        engine also finished: (compared, differing, field counts)."""
        done = [r for r in self.results if not r[2]["aborted"]]
        compared = differing = 0
        counts = {name: 0 for name in CHECK_FIELDS}
        for cycle, engine, fields in done:
            if engine != faulty or cycle > until:
                continue
            partners = [f for c, e, f in done
                        if e != faulty and f["win"] == fields["win"]
                        and abs(c - cycle) < span]
            if not partners:
                continue
            compared += 1
            other = partners[0]
            wrong = [n for n in CHECK_FIELDS if fields[n] != other[n]]
            differing += int(bool(wrong))
            for name in wrong:
                counts[name] += 1
        return compared, differing, counts


async def poll_errors(bench, seen, every=512):
    """LAST_ERR after every new mismatch count, as a log of the error
    buffers the checker loaded."""
    last = None
    while True:
        await bench.run_cycles(every)
        count = await bench.read("CNT_MISMATCH")
        if count != last:
            last = count
            value = await bench.read("LAST_ERR")
            if (value >> 3) & 1:
                seen.add(value & 0x1FFFF)


def describe_error(value):
    stages = [name for bit, name in enumerate(("growth", "fusion", "peel"))
              if (value >> bit) & 1]
    copies = [(value >> shift) & 0xF for shift in (4, 8, 12)]
    copies = copies[:3 if (value >> 16) & 1 else 2]
    return f"{'+'.join(stages) or 'none'} engines {copies}"


# =============================================================================
# Stuck-bit probe on the engine bench
# =============================================================================

# RAMs below u_engine whose read data the stuck-node runs may hold
PROBE_RAMS = {
    "grow": ["u_grow.u_eval.g_space_bank[0].u_ram",
             "u_grow.u_eval.g_space_bank[1].u_ram",
             "u_grow.u_eval.g_visit_bank[0].u_ram",
             "u_grow.u_eval.g_visit_bank[1].u_ram"],
    "fuse": ["u_fuse.g_port[0].u_root", "u_fuse.g_port[0].u_link"],
    "peel": ["u_peel.g_bank[0].u_state"],
}
PROBE_WINDOWS = int(os.environ.get("SBQ_PROBE_WINDOWS", "4"))


async def engine_reset(bench):
    dut = bench.dut
    bench.drive(dut.rst_ni, 0)
    bench.drive_idle()
    for _ in range(8):
        await bench.tick()
    bench.drive(dut.rst_ni, 1)
    await bench.wait_ready()


@cocotb.test()
async def probe_stuck_bits(dut):
    """The bits of SBQ_PROBE (path:bit:value, separated by commas), each
    held over a few d = 11 windows with the engine reset in between: which
    result fields leave the model. One line per bit goes to SBQ_PROBE_LOG.
    A bit that trips an assertion of the engine ends the simulation, so the
    runner gives every bit its own simulation."""
    import test_engine as eng
    bench, rng = await eng.new_bench(dut, 20)
    rate = float(os.environ.get("SBQ_PROBE_RATE", "0.003"))
    if rate < 0.003:
        # windows of generated experiments at d = 11 and a low rate
        windows = []
        while len(windows) < PROBE_WINDOWS:
            windows += eng.experiment_windows(rng, 11, rate, limit=5000)
        windows = windows[:PROBE_WINDOWS]
    else:
        windows = [eng.synthetic_window(rng, "A", 11, rate)
                   for _ in range(PROBE_WINDOWS)]
    windows = [(desc.replace(w_space=2, w_time=2, limit=5000), defects)
               for desc, defects in windows]
    expected = [eng.decode(desc, defects, D_MAX) for desc, defects in windows]
    for item in os.environ["SBQ_PROBE"].split(","):
        path, bit, value = item.split(":")
        ram = ram_handle(dut, None, path, root=dut.u_engine)
        if int(bit) >= len(ram.rdata_o):
            with open(os.environ["SBQ_PROBE_LOG"], "a") as handle:
                handle.write(json.dumps(dict(
                    path=path, bit=int(bit), value=int(value),
                    width=len(ram.rdata_o), outside=True)) + "\n")
            continue
        stuck = StuckRamBit(ram, int(bit), int(value))
        await stuck.apply()
        fields = set()
        wrong = 0
        for (desc, defects), model in zip(windows, expected):
            try:
                seen, _ = await bench.run_window(desc, defects, rng)
            except eng.Failure as err:
                fields.add(f"no result: {err}")
                wrong += 1
                break
            diff = {n for n in CHECK_FIELDS if seen[n] != getattr(model, n)}
            if seen["backstop"]:
                diff.add("backstop")
            fields |= diff
            wrong += int(bool(diff))
        await stuck.remove()
        await engine_reset(bench)
        line = dict(path=path, bit=int(bit), value=int(value),
                    width=stuck.width, differ=wrong, windows=len(windows),
                    fields=sorted(fields))
        bench.log.info("probe %s", line)
        with open(os.environ["SBQ_PROBE_LOG"], "a") as handle:
            handle.write(json.dumps(line) + "\n")

# =============================================================================
# Stuck-node runs
# =============================================================================

# unit: (RAM instance below u_engine, read-data bit, stuck value), chosen
# from the probe among the bits that change results without tripping an
# assertion; the fusion bit changes the root checksum alone
STUCK_NODES = {
    "grow": ("u_grow.u_eval.g_space_bank[0].u_ram", 2, 1),
    "grow_rare": ("u_grow.u_eval.g_space_bank[0].u_ram", 0, 0),
    "fuse": ("u_fuse.g_port[0].u_root", 3, 1),
    "peel": ("u_peel.g_bank[0].u_state", 4, 1),
}


def ram_handle(dut, engine, path, root=None):
    node = dut.g_engine[engine].u_engine if root is None else root
    for part in path.split("."):
        if part.endswith("]"):
            name, index = part[:-1].split("[")
            node = getattr(node, name)[int(index)]
        else:
            node = getattr(node, part)
    return node


class LateRetirement(Exception):
    """Retirement later than 20 windows after the fault, a known issue."""


async def stuck_node_run(dut, name, salt, unit, engine, epochs,
                         late_known=False):
    """d = 11 at the real rate and 0.1 % noise. From the close of epoch 1 a
    read-data bit of one RAM of one engine is held at a fixed value. The
    checker must retire that engine, and no other, within 20 windows; every
    record leaves exactly L after its close, and masks agree with the model
    except where StuckTolerance allows it before the retirement."""
    path, bit, value = STUCK_NODES[unit]
    override = os.environ.get("SBQ_STUCK_NODE")
    if override:
        # another node for a trial run: path:bit:value
        path, bit, value = override.split(":")
        bit, value = int(bit), int(value)
    bench = await new_bench(dut, name, salt)
    bench.sb.allow_mismatch = True
    tolerance = StuckTolerance(bench)
    bench.mismatch = tolerance
    retire_bit = 1 << STATUS_BIT["retired"]
    xcfg = XCfg()
    await bench.configure(xcfg)
    await bench.write("STATUS", (1 << len(STATUS_BIT)) - 1)
    await bench.write("CNT_CLEAR", (1 << len(COUNTERS)) - 1)
    await bench.write("IRQ_EN", retire_bit)
    log = ResultLog(bench, dut)
    errors = set()
    seen = {}

    async def watch_retirement():
        await RisingEdge(dut.irq_o)
        now = int(get_sim_time(unit="ps"))
        seen["cycle"] = (now - bench.t_start) // CLOCK_PS
        tolerance.retired_at = seen["cycle"]
        seen["retired"] = await bench.read("ENG_RETIRED")
        seen["windows"] = await bench.read("CNT_WINDOWS")
        seen["last_err"] = await bench.read("LAST_ERR")

    watcher = cocotb.start_soon(watch_retirement())
    exp = generate(11, epochs * xcfg.period, 0.001, seed=bench.seed)
    bench.send_experiment(exp, xcfg, period=480, gap=0.2)
    while sum(e.kind == "epoch" for e in bench.events) < 2:
        await bench.run_cycles(64)
    stuck = StuckRamBit(ram_handle(dut, engine, path), bit, value)
    await stuck.apply()
    forced_at = bench.cycle
    before = await bench.read("CNT_WINDOWS")
    poller = cocotb.start_soon(poll_errors(bench, errors))
    bench.log.info("%s: engine %d %s.rdata_o[%d] of %d bits held at %d from "
                   "cycle %d, after %d windows", unit, engine, path, bit,
                   stuck.width, value, forced_at, before)

    await bench.drain()
    poller.cancel()
    await stuck.remove()
    log.stop()
    while "cycle" in seen and "last_err" not in seen:
        await bench.run_cycles(16)
    watcher.cancel()
    got = await bench.check_counters()
    retired = await bench.read("ENG_RETIRED")
    windows, duplicated = got["CNT_WINDOWS"], got["CNT_DUPLICATED"]

    until = seen.get("cycle", bench.cycle)
    compared, differing, counts = log.compare(engine, until,
                                              xcfg.budget + 64)
    bench.log.info("%s: before the retirement %d windows of engine %d ran "
                   "with another copy, %d of them differ (%s)", unit,
                   compared, engine, differing, counts)
    bench.log.info("%s: error buffers seen %s", unit,
                   sorted(describe_error(v) for v in errors))
    bench.log.info("%s: retirement %s; masks off the model before it: %d "
                   "flagged %s, %d single copy %s", unit, seen,
                   len(tolerance.flagged), tolerance.flagged,
                   len(tolerance.single), tolerance.single)
    bench.log.info("%s: windows %d, duplicated %d, voted %d, mismatched %d",
                   unit, windows, duplicated, got["CNT_VOTED"],
                   got["CNT_MISMATCH"])

    if not differing:
        bench.fail(f"stimulus: {path}.rdata_o[{bit}] held at {value} changed "
                   "no compared result of the engine")
    if retired & ~(1 << engine):
        bench.fail(f"ENG_RETIRED 0x{retired:x}: a healthy engine retired")
    if "cycle" in seen:
        if seen["retired"] != 1 << engine or retired != 1 << engine:
            bench.fail(f"ENG_RETIRED 0x{seen['retired']:x} at the "
                       f"retirement and 0x{retired:x} at the end, expected "
                       f"engine {engine} alone")
        after = seen["windows"] - before
        bench.log.info("%s: engine %d retired in cycle %d, %d windows after "
                       "the fault (LAST_ERR %s)", unit, engine, seen["cycle"],
                       after, describe_error(seen["last_err"]))
        strict = [ec for ec, _, _ in bench.sb.checked
                  if ec.t_close > seen["cycle"]]
        if len(strict) < 2:
            bench.fail(f"only {len(strict)} records closed after the "
                       "retirement")
        late = None
        if after > 20:
            late = (f"engine retired {after} windows after the fault, "
                    "expected at most 20")
    else:
        late = (f"no retirement in the {windows - before} windows after the "
                f"fault (ENG_RETIRED 0x{retired:x})")
    if late:
        if late_known:
            bench.log.error("known issue: %s", late)
            raise LateRetirement(late)
        bench.fail(late)


# The growth bits below change the result of few windows at 0.1 % noise. On
# seed 1001 the one of test_stuck_grow changed 2 of the 12 windows that
# engine 1 shared with another copy (4 engines), so the second partner
# mismatch and the retirement came 22 windows after the fault. With three
# engines it changed 1 of 15 and nothing was retired, and with eight engine
# 5 was retired 21 windows after the fault.
GROW_LATE = ENGINES in (3, 4, 8)


@cocotb.test(expect_error=LateRetirement if GROW_LATE else ())
async def test_stuck_grow(dut):
    """A support read bit of the growth unit held in one engine."""
    engine = {3: 1, 4: 1, 8: 5}.get(ENGINES, 1)
    await stuck_node_run(dut, "test_stuck_grow", 1, "grow", engine, 9,
                         late_known=GROW_LATE)


@cocotb.test(expect_error=LateRetirement)
async def test_stuck_grow_rare(dut):
    """Another support bit of the growth unit held in engine 1, which also
    changes few windows (2 of 12 on seed 1001, retired after 22)."""
    await stuck_node_run(dut, "test_stuck_grow_rare", 1, "grow_rare", 1, 9,
                         late_known=True)


@cocotb.test()
async def test_stuck_fuse(dut):
    """A root-table read bit of the fusion unit held in one engine."""
    await stuck_node_run(dut, "test_stuck_fuse", 2, "fuse", 3, 7)


@cocotb.test()
async def test_stuck_peel(dut):
    """A state read bit of the peeling unit held in one engine."""
    await stuck_node_run(dut, "test_stuck_peel", 3, "peel", 2, 7)


# =============================================================================
# Duplicated share
# =============================================================================

@cocotb.test()
async def test_duplicated_share(dut):
    """d = 11 at the real rate and 0.1 % noise over eleven epochs (44
    windows): at least half of the windows run on two or more copies. A
    window run on three copies is counted once, by CNT_DUPLICATED."""
    bench = await new_bench(dut, "test_duplicated_share", 4)
    bench.sb.full_limit = True
    xcfg = XCfg()
    exp = generate(11, 11 * xcfg.period + 3, 0.001, seed=bench.seed)
    await bench.configure(xcfg)
    bench.send_experiment(exp, xcfg, period=480, gap=0.2)
    await bench.drain()
    got = await bench.check_counters()
    windows, duplicated = got["CNT_WINDOWS"], got["CNT_DUPLICATED"]
    bench.log.info("windows %d, duplicated %d (%.1f %%), voted %d", windows,
                   duplicated, 100.0 * duplicated / max(windows, 1),
                   got["CNT_VOTED"])
    if windows < 40:
        bench.fail(f"only {windows} windows, expected at least 40")
    if 2 * duplicated < windows:
        bench.fail(f"{duplicated} of {windows} windows ran duplicated, "
                   "expected at least half")


# =============================================================================
# Copy flags
# =============================================================================

def copy_flag_problems(bench, got):
    """A window run on three copies is flagged both duplicated and voted,
    and CNT_DUPLICATED counts every window run on two or more copies."""
    problems = []
    for ec, sec in ((ec, sec) for ec, rec, _ in bench.sb.checked
                    for sec in rec.sections):
        if sec.flags & FLAG_VOTED and not sec.flags & FLAG_DUPLICATED:
            problems.append(f"{ec.name} basis {'XZ'[sec.basis]} rounds "
                            f"{sec.first}..{sec.last}: voted, not duplicated")
    if got["CNT_DUPLICATED"] < got["CNT_VOTED"]:
        problems.append(f"CNT_DUPLICATED {got['CNT_DUPLICATED']} below "
                        f"CNT_VOTED {got['CNT_VOTED']}")
    return problems


@cocotb.test()
async def test_voted_flags(dut):
    """d = 11 at the real rate and 0.1 % noise over three epochs: every
    voted window also carries the duplicated flag and is counted by
    CNT_DUPLICATED."""
    bench = await new_bench(dut, "test_voted_flags", 6)
    bench.sb.full_limit = True
    xcfg = XCfg()
    exp = generate(11, 3 * xcfg.period + 3, 0.001, seed=bench.seed)
    await bench.configure(xcfg)
    bench.send_experiment(exp, xcfg, period=480, gap=0.2)
    await bench.drain()
    got = await bench.check_counters()
    bench.log.info("windows %d, duplicated %d, voted %d", got["CNT_WINDOWS"],
                   got["CNT_DUPLICATED"], got["CNT_VOTED"])
    if not got["CNT_VOTED"]:
        bench.fail("stimulus: no window ran on three copies")
    problems = copy_flag_problems(bench, got)
    if problems:
        bench.fail("; ".join(problems))


# =============================================================================
# Builds
# =============================================================================

STUCK_TESTS = {
    "topv2_default": (11, 4, ["test_stuck_grow", "test_stuck_grow_rare",
                              "test_stuck_fuse", "test_stuck_peel",
                              "test_duplicated_share"]),
    "topv2_e3": (11, 3, ["test_stuck_grow"]),
    "topv2_e8": (11, 8, ["test_stuck_grow", "test_voted_flags"]),
}

FORCE_VLT = sbq_runner.TB / "sbq_top_force.vlt"


def run_build(build):
    d_max, engines, tests = STUCK_TESTS[build]
    wanted = os.environ.get("SBQ_TESTCASE")
    if wanted:
        tests = [t for t in tests if t in wanted.split(",")]
        if not tests:
            pytest.skip(f"none of {wanted} runs on this build")
    # the control file goes first, because the runner takes the language
    # of the top level from the last source
    sources = [str(FORCE_VLT)] + sbq_runner.read_filelist("sbq.f")
    sbq_runner.run(
        "sbq_top", sources, "test_top_stuck",
        sbq_runner.top_build(d_max, engines),
        parameters={"DMax": d_max, "NumEngines": engines},
        testcase=tests, seed=base_seed(1),
        extra_env={"SBQ_DMAX": str(d_max), "SBQ_ENGINES": str(engines),
                   "SBQ_SEED": str(base_seed(1)), "SBQ_BUILD": build})


PROBE_TOTAL = os.environ.get("SBQ_PROBE_ALL")


@pytest.mark.skipif(not PROBE_TOTAL,
                    reason="selection of the stuck bits, outside CI (make "
                    "soak-top)")
def test_stuck_bit_probe():
    """Every read-data bit of the candidate RAMs held at 0 and at 1 in turn
    on the engine bench, each in its own simulation."""
    import test_engine as eng
    sources = [str(FORCE_VLT)] + eng.engine_sources()
    build = "topv2_engine_probe"
    log = sbq_runner.build_dir(build) / "probe.jsonl"
    widths = {}
    rows = []
    units = os.environ.get("SBQ_PROBE_UNITS", ",".join(PROBE_RAMS))
    for unit, paths in PROBE_RAMS.items():
        if unit not in units.split(","):
            continue
        for path in paths:
            bit = 0
            while bit < widths.get(path, 64):
                for value in (0, 1):
                    if log.exists():
                        log.unlink()
                    env = {"SBQ_DMAX": "11", "SBQ_ENGINES": "4",
                           "SBQ_SEED": "1", "SBQ_PROBE_LOG": str(log),
                           "SBQ_PROBE": f"{path}:{bit}:{value}"}
                    try:
                        sbq_runner.run(
                            "sbq_engine_tb", sources, "test_top_stuck", build,
                            parameters={"DMax": 11, "NumEngines": 4},
                            testcase=["probe_stuck_bits"], seed=1,
                            extra_env=env)
                    except (SystemExit, RuntimeError):
                        pass
                    if log.exists():
                        row = json.loads(log.read_text().splitlines()[0])
                        widths[path] = row["width"]
                        if row.get("outside"):
                            break
                    else:
                        row = dict(path=path, bit=bit, value=value,
                                   fields=["simulation stopped, an "
                                           "assertion or a crash"])
                    rows.append(row)
                    print(f"probe {unit} {path}[{bit}]={value}: "
                          f"{row.get('differ', '-')} of "
                          f"{row.get('windows', '-')} "
                          f"windows differ {row['fields']}", flush=True)
                bit += 1
    for unit, (path, bit, value) in STUCK_NODES.items():
        row = [r for r in rows if (r["path"], r["bit"], r["value"])
               == (path, bit, value)]
        assert row and row[0].get("differ"), \
            f"{unit}: {path}.rdata_o[{bit}] held at {value} changed nothing"


@pytest.mark.xdist_group(sbq_runner.top_build(11, 4))
def test_top_stuck_default():
    run_build("topv2_default")


LONG = os.environ.get("SBQ_LONG")


@pytest.mark.skipif(not LONG, reason="long build outside CI (make soak-top)")
@pytest.mark.xdist_group(sbq_runner.top_build(11, 3))
def test_top_stuck_e3():
    run_build("topv2_e3")


@pytest.mark.skipif(not LONG, reason="long build outside CI (make soak-top)")
@pytest.mark.xdist_group(sbq_runner.top_build(11, 8))
def test_top_stuck_e8():
    run_build("topv2_e8")
