# =============================================================================
# test_engine_backstop.py : engine cycle backstop under a held RAM bit
# =============================================================================

import json
import os
import re
import sys
from pathlib import Path

import cocotb
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_runner  # noqa: E402
import test_engine as eng  # noqa: E402
from model.constants import ABORT_CYCLES, SCRUB_DIVISOR  # noqa: E402
from sbq_top_build import FORCE_VLT  # noqa: E402
from test_top_stuck import (  # noqa: E402
    ERROR_LIMIT, StuckRamBit, engine_reset, ram_handle)

D_MAX = eng.D_MAX
CFG = eng.CFG
LINK = "u_fuse.g_port[0].u_link"
SCRUB_SLICE = -(-(CFG.LAYERS_MAX + 1) * CFG.VPL // SCRUB_DIVISOR)
IDLE_BOUND = ABORT_CYCLES + SCRUB_SLICE + 8
RELEASE_MARK = "held bit released at"


# =============================================================================
# Windows
# =============================================================================

def heavy_window(rng, d, rate, limit):
    """An A window at weights 2 whose clusters merge often, so that finds
    follow links."""
    desc, defects = eng.synthetic_window(rng, "A", d, rate)
    return desc.replace(w_space=2, w_time=2, limit=limit), defects


async def run_held(bench, rng, stuck, desc, defects, abort_at=None):
    """One window with the bit held, then the bit released. Returns the
    result fields and corrections."""
    await stuck.apply()
    try:
        seen, corrections = await bench.run_window(
            desc, defects, rng, settle=IDLE_BOUND + 4, abort_at=abort_at)
    finally:
        await stuck.remove()
    return seen, corrections


# =============================================================================
# Search
# =============================================================================

SEARCH = os.environ.get("SBQ_BACKSTOP_SEARCH")


@cocotb.test(skip=not SEARCH)
async def search_backstop(dut):
    """Every bit and value of SBQ_BACKSTOP_SEARCH (path:first-last) held
    over SBQ_BACKSTOP_WINDOWS heavy windows, with the engine reset after
    each. A window whose result carries the backstop bit goes to
    SBQ_BACKSTOP_LOG as one JSON line."""
    bench, rng = await eng.new_bench(dut, 40)
    path, bits = SEARCH.split(":")
    first, last = (int(x) for x in bits.split("-"))
    ram = ram_handle(dut, None, path, root=dut.u_engine)
    count = int(os.environ.get("SBQ_BACKSTOP_WINDOWS", "4"))
    rate = float(os.environ.get("SBQ_BACKSTOP_RATE", "0.03"))
    limit = int(os.environ.get("SBQ_BACKSTOP_LIMIT", "2000"))
    log = Path(os.environ["SBQ_BACKSTOP_LOG"])
    for bit in range(first, min(last, len(ram.rdata_o) - 1) + 1):
        for value in (0, 1):
            stuck = StuckRamBit(ram, bit, value)
            for index in range(count):
                state = rng.bit_generator.state
                desc, defects = heavy_window(rng, D_MAX, rate, limit)
                try:
                    seen, _ = await run_held(bench, rng, stuck, desc, defects)
                except eng.Failure as err:
                    seen = dict(error=str(err))
                row = dict(path=path, bit=bit, value=value, index=index,
                           backstop=seen.get("backstop"),
                           aborted=seen.get("aborted"),
                           cycles=seen.get("cycles"), error=seen.get("error"),
                           defects=len(defects), limit=limit)
                bench.log.info("search %s", row)
                if seen.get("backstop") or seen.get("error"):
                    row.update(descriptor=eng.describe(desc),
                               defects_list=defects,
                               rng=json.dumps(state))
                    with log.open("a") as handle:
                        handle.write(json.dumps(row) + "\n")
                await engine_reset(bench)


# =============================================================================
# Held link bit
# =============================================================================

CASES = Path(__file__).resolve().parent / "cases"
CASE_NAME = os.environ.get("SBQ_BACKSTOP_CASE", "backstop_link0_d5.json")


def load_case():
    case = json.loads((CASES / CASE_NAME).read_text())
    desc = eng.Descriptor(**case["descriptor"])
    defects = [tuple(x) for x in case["defects"]]
    held = case["held"]
    return case, desc, defects, (held["path"], held["bit"], held["value"])


def now_ps():
    return int(get_sim_time(unit="ps"))


async def backstop_window(dut, salt, limit=None, abort_at=None):
    """The case window with its bit held, at its own work limit or the one
    given, with an abort request abort_at cycles after the dispatch when
    given: the result fields, the bench and its generator."""
    case, desc, defects, (path, bit, value) = load_case()
    if limit is not None:
        desc = desc.replace(limit=limit)
    bench, rng = await eng.new_bench(dut, salt)
    stuck = StuckRamBit(ram_handle(dut, None, path, root=dut.u_engine), bit,
                        value)
    bench.log.info("held bit applied at %d ps: %s.rdata_o[%d] at %d",
                   now_ps(), path, bit, value)
    seen, corrections = await run_held(bench, rng, stuck, desc, defects,
                                       abort_at)
    bench.log.info("%s %d ps", RELEASE_MARK, now_ps())
    bench.log.info("%s: backstop %d aborted %d, result %d cycles after the "
                   "dispatch (limit %d), idle at %s, %d corrections",
                   case["name"], seen["backstop"], seen["aborted"],
                   seen["cycles"], desc.limit, seen["idle"], len(corrections))
    return bench, rng, desc, defects, seen


@cocotb.test()
async def test_backstop_result(dut):
    """A link read bit held at 1 keeps a find from ending, so the window
    runs to its work limit. The result carries the backstop and the aborted
    bit, the engine scrubs its slice and is idle and ready again, and with
    the bit released the same window and two more match the model."""
    bench, rng, desc, defects, seen = await backstop_window(dut, 41)
    problems = []
    if not seen["backstop"]:
        problems.append("stimulus: the backstop did not fire")
    if not seen["aborted"]:
        problems.append("backstop result without the aborted bit")
    if seen["idle"] is None or seen["idle"] - seen["cycles"] > IDLE_BOUND:
        problems.append(f"idle_o {seen['idle']} cycles after the dispatch, "
                        f"result at {seen['cycles']}, bound {IDLE_BOUND}")
    if not int(dut.ready_o.value):
        problems.append("ready_o low after the backstop")
    assert not problems, "; ".join(problems)

    # same window and two heavy ones, bit released
    again = desc.replace(win=(desc.win + 1) % CFG.WIN_ENTRIES)
    await eng.check_window(bench, rng, "case window, bit released", again,
                           defects, gap=0.0)
    for n in range(2):
        window = heavy_window(rng, desc.d, 0.03, desc.limit)
        await eng.check_window(bench, rng, f"heavy window {n}", *window)
    bench.finish()


@cocotb.test()
async def test_backstop_within_limit(dut):
    """The backstop result pulse comes at most limit cycles after the
    dispatch cycle, as the engine protocol bounds every result."""
    bench, _, desc, _, seen = await backstop_window(dut, 42)
    assert seen["backstop"], "stimulus: the backstop did not fire"
    assert seen["cycles"] <= desc.limit, \
        f"backstop result {seen['cycles']} cycles after the dispatch, " \
        f"limit {desc.limit}"


@cocotb.test()
async def test_backstop_cut_limit(dut):
    """A copy whose work limit was cut short by its deadline meets the
    backstop at that limit. The scheduler aborts a copy still running at the
    deadline, which is limit cycles after the dispatch, so the abort request
    of that cycle must find the backstop result already given and be
    ignored: the copy is reported as a backstop, within its limit."""
    # Cut by an eighth, which keeps the held find in the window's path.
    _, desc, _, _ = load_case()
    cut = desc.limit - desc.limit // 8
    bench, _, desc, _, seen = await backstop_window(dut, 43, limit=cut,
                                                    abort_at=cut)
    problems = []
    if not seen["backstop"]:
        problems.append("result without the backstop bit")
    if not seen["aborted"]:
        problems.append("backstop result without the aborted bit")
    if seen["cycles"] > cut:
        problems.append(f"result {seen['cycles']} cycles after the dispatch, "
                        f"cut limit {cut}")
    if seen["abort_cycle"] is not None and seen["abort_cycle"] < seen["cycles"]:
        problems.append(f"deadline abort in cycle {seen['abort_cycle']} came "
                        f"before the result in cycle {seen['cycles']}")
    assert not problems, "; ".join(problems)


# =============================================================================
# Builds
# =============================================================================

ASSERT_LINE = re.compile(r"^\[(\d+)\] %Error: .*Assertion failed in (\S+?):?\s")
MARK_LINE = re.compile(r"held bit applied at (\d+) ps|"
                       + RELEASE_MARK + r" (\d+) ps")


def assertion_problems(text):
    """Assertion failures outside a held interval, and errors that are not
    assertions. Verilator prints the time in ps here (1 ps precision)."""
    intervals = []
    for found in MARK_LINE.finditer(text):
        if found.group(1):
            intervals.append([int(found.group(1)), None])
        elif intervals:
            intervals[-1][1] = int(found.group(2))
    problems = []
    failed = set()
    for line in text.splitlines():
        if "%Error" not in line:
            continue
        found = ASSERT_LINE.search(line)
        if not found:
            problems.append(f"error that is no assertion: {line.strip()}")
            continue
        time = int(found.group(1))
        failed.add(found.group(2).rsplit(".", 1)[-1])
        if not any(start <= time <= (end if end is not None else time)
                   for start, end in intervals):
            problems.append(f"assertion outside the held bit: {line.strip()}")
    return problems, failed


def run_case(d_max):
    from cocotb_tools.runner import get_results
    build = f"engine_backstop_d{d_max}"
    params = {"DMax": d_max, "NumEngines": 4}
    runner = sbq_runner.Runner()
    runner.build(
        sources=[str(FORCE_VLT)] + eng.engine_sources(),
        includes=[str(sbq_runner.RTL)], hdl_toplevel="sbq_engine_tb",
        parameters=params,
        build_args=sbq_runner.VERILATOR_ARGS + ["--top-module",
                                                "sbq_engine_tb"],
        build_dir=sbq_runner.BUILD / build, timescale=("1ns", "1ps"),
        always=False)
    folder = sbq_runner.BUILD / build / "case"
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "sim.log"
    tests = ["test_backstop_result", "test_backstop_within_limit",
             "test_backstop_cut_limit"]
    # The engine's own assertions fire on the held bit and must not stop
    # the run, so the error limit is raised and the log is read instead.
    # The simulator then ends with an error code, which is not a failure.
    results = folder / "results.xml"
    if results.exists():
        results.unlink()
    try:
        runner.test(
            test_module="test_engine_backstop", hdl_toplevel="sbq_engine_tb",
            hdl_toplevel_lang="verilog", testcase=tests, seed=1,
            build_dir=sbq_runner.BUILD / build, test_dir=folder,
            parameters=params,
            extra_env={"SBQ_ROOT": str(sbq_runner.ROOT), "SBQ_DMAX": str(d_max),
                       "SBQ_ENGINES": "4", "SBQ_SEED": "1"},
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+1",
                      ERROR_LIMIT],
            results_xml=str(results), timescale=("1ns", "1ps"),
            log_file=log)
    except (RuntimeError, SystemExit):
        pass
    assert results.exists(), f"the simulation wrote no results, see {log}"
    ran, failed = get_results(results)
    assert ran == len(tests) and failed == 0, \
        f"{failed} of {ran} engine backstop tests failed, see {log}"
    problems, fired = assertion_problems(log.read_text(errors="replace"))
    print(f"assertions fired while the bit was held: {sorted(fired)}")
    assert "window_within_steps" in fired, \
        "no backstop seen by the engine's own assertion"
    assert not problems, "\n".join(problems[:5])


def test_engine_backstop_d5():
    run_case(5)
