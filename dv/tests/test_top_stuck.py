# =============================================================================
# test_top_stuck.py : stuck nodes inside one engine, duplicated share
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import RisingEdge, ValueChange
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_runner  # noqa: E402
from sbq_env import (  # noqa: E402
    CLOCK_PS, COUNTERS, STATUS_BIT, base_seed, generate)
from model.constants import Cfg  # noqa: E402
from model.experiment import XCfg  # noqa: E402
from model.structs import Types  # noqa: E402
from test_top import StuckTolerance, new_bench  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "11"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "4"))
CHECK_FIELDS = ("overflow", "steps", "grow_count", "fuse_check", "peel_sig",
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

    def apply(self):
        self.forced.value = self.value << self.bit
        self.enable.value = 1 << self.bit

    def remove(self):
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
    stages = [name for bit, name in enumerate(("steps", "fusion", "peel"))
              if (value >> bit) & 1]
    copies = [(value >> shift) & 0xF for shift in (4, 8, 12)]
    copies = copies[:3 if (value >> 16) & 1 else 2]
    return f"{'+'.join(stages) or 'none'} engines {copies}"


# =============================================================================
# Stuck-node runs
# =============================================================================

# unit: (RAM instance below u_engine, read-data bit, stuck value)
STUCK_NODES = {
    "grow": ("u_grow.u_eval.g_space_bank[0].u_ram", 0, 1),
    "fuse": ("u_fuse.g_port[0].u_root", 0, 1),
    "peel": ("u_peel.g_bank[0].u_state", 0, 1),
}


def ram_handle(dut, engine, path):
    node = dut.g_engine[engine].u_engine
    for part in path.split("."):
        if part.endswith("]"):
            name, index = part[:-1].split("[")
            node = getattr(node, name)[int(index)]
        else:
            node = getattr(node, part)
    return node


async def stuck_node_run(dut, name, salt, unit, engine, epochs):
    """d = 11 at the real rate and 0.1 % noise. From the close of epoch 1 a
    read-data bit of one RAM of one engine is held at a fixed value. The
    checker must retire that engine, and no other, within 20 windows; every
    record leaves exactly L after its close, and masks agree with the model
    except where StuckTolerance allows it before the retirement."""
    path, bit, value = STUCK_NODES[unit]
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
    stuck.apply()
    forced_at = bench.cycle
    before = await bench.read("CNT_WINDOWS")
    poller = cocotb.start_soon(poll_errors(bench, errors))
    bench.log.info("%s: engine %d %s.rdata_o[%d] of %d bits held at %d from "
                   "cycle %d, after %d windows", unit, engine, path, bit,
                   stuck.width, value, forced_at, before)

    await bench.drain()
    poller.cancel()
    stuck.remove()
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
    if "cycle" not in seen:
        bench.fail(f"no retirement reported (ENG_RETIRED 0x{retired:x}, "
                   f"{windows - before} windows after the fault)")
    if seen["retired"] != 1 << engine or retired != 1 << engine:
        bench.fail(f"ENG_RETIRED 0x{seen['retired']:x} at the retirement "
                   f"and 0x{retired:x} at the end, expected engine {engine} "
                   "alone")
    after = seen["windows"] - before
    bench.log.info("%s: engine %d retired in cycle %d, %d windows after the "
                   "fault (LAST_ERR %s)", unit, engine, seen["cycle"], after,
                   describe_error(seen["last_err"]))
    if after > 20:
        bench.fail(f"engine retired {after} windows after the fault, "
                   "expected at most 20")
    strict = [ec for ec, _, _ in bench.sb.checked
              if ec.t_close > seen["cycle"]]
    if len(strict) < 2:
        bench.fail(f"only {len(strict)} records closed after the "
                   "retirement")


@cocotb.test()
async def test_stuck_grow(dut):
    """A support read bit of the growth unit held in one engine."""
    engine = {3: 1, 4: 1, 8: 5}.get(ENGINES, 1)
    epochs = 9 if ENGINES == 3 else 7
    await stuck_node_run(dut, "test_stuck_grow", 1, "grow", engine, epochs)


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
# Builds
# =============================================================================

STUCK_TESTS = {
    "topv2_default": (11, 4, ["test_stuck_grow", "test_stuck_fuse",
                              "test_stuck_peel", "test_duplicated_share"]),
    "topv2_e3": (11, 3, ["test_stuck_grow"]),
    "topv2_e8": (11, 8, ["test_stuck_grow"]),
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
        "sbq_top", sources, "test_top_stuck", f"top_{build}",
        parameters={"DMax": d_max, "NumEngines": engines},
        testcase=tests, seed=base_seed(1),
        extra_env={"SBQ_DMAX": str(d_max), "SBQ_ENGINES": str(engines),
                   "SBQ_SEED": str(base_seed(1)), "SBQ_BUILD": build})


def test_top_stuck_default():
    run_build("topv2_default")


def test_top_stuck_e3():
    run_build("topv2_e3")


def test_top_stuck_e8():
    run_build("topv2_e8")
