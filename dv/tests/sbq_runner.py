# =============================================================================
# sbq_runner.py : builds and runs one cocotb bench under Verilator
# =============================================================================

import fcntl
import os
import uuid
from pathlib import Path

from cocotb_tools.runner import Verilator

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
TB = ROOT / "dv" / "tb"
BUILD = ROOT / "build"

# Coverage builds (SBQ_COVERAGE=1, set by make coverage) keep their own build
# folders and write one data file per simulation run.
COVERAGE = os.environ.get("SBQ_COVERAGE", "0") == "1"
COVERAGE_BUILD = BUILD / "cov"
COVERAGE_DATA = COVERAGE_BUILD / "data"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# cover-point modules, bound into every build that holds their target
COVER_BINDS = {
    "sbq_top.sv": TB / "sbq_top_cover.sv",
    "sbq_ingest.sv": TB / "sbq_ingest_cover.sv",
    "sbq_checker.sv": TB / "sbq_checker_cover.sv",
    "sbq_sched_engines.sv": TB / "sbq_sched_cover.sv",
    "sbq_engine_corr.sv": TB / "sbq_engine_corr_cover.sv",
}

# Verilator options shared by every bench: assertions on, random initial
# state so that nothing relies on initial values.
VERILATOR_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-UNUSEDPARAM",
    "-Wno-UNUSEDSIGNAL",
]


# The model's C++ is compiled at -O1 rather than Verilator's -Os. It
# simulates as fast and compiles in about two thirds of the time, and the
# suite spends most of its processor time in these compiles.
MAKE_ARGS = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1"]


class Runner(Verilator):
    """Verilator runner that passes MAKE_ARGS to the model's make."""

    def _build_command(self):
        commands = super()._build_command()
        if commands[-1][0] != "make":
            raise RuntimeError("unexpected Verilator build command: "
                               f"{commands[-1]}")
        commands[-1] = list(commands[-1]) + MAKE_ARGS
        return commands


def read_filelist(name):
    """Source files of an rtl/*.f list, relative paths resolved."""
    files = []
    for line in (RTL / name).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//") or line.startswith("+"):
            continue
        files.append(str((RTL / line).resolve()))
    return files


def build_dir(build_name):
    """Folder of a bench build, made if missing: coverage builds have their
    own."""
    folder = (COVERAGE_BUILD if COVERAGE else BUILD) / build_name
    folder.mkdir(parents=True, exist_ok=True)
    return folder


def top_build(d_max, engines):
    """Build folder name of the top at one configuration, shared by every
    top-level test file."""
    return f"top_d{d_max}_e{engines}"


def compile_bench(toplevel, sources, build_name, parameters=None,
                  defines=None):
    """Compiles a bench into its build folder unless it is up to date there,
    and returns the folder.

    Pytest workers that use one build take a file lock for the compile, so
    the first compiles while the others wait and then find the model built.
    Verilator skips a build whose sources and options are unchanged."""
    folder = build_dir(build_name)
    build_args = VERILATOR_ARGS + ["--top-module", toplevel]
    if COVERAGE:
        build_args = build_args + COVERAGE_ARGS
        sources = with_cover_points(sources)
    with open(folder / "compile.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        Runner().build(
            sources=sources,
            includes=[str(RTL)],
            hdl_toplevel=toplevel,
            parameters=parameters or {},
            defines=defines or {},
            build_args=build_args,
            build_dir=folder,
            timescale=("1ns", "1ps"),
            always=False,
        )
    return folder


def run(toplevel, sources, test_module, build_name, parameters=None,
        defines=None, testcase=None, seed=1, extra_env=None,
        test_filter=None, test_dir=None, plusargs=(), log_file=None,
        results_xml=None):
    """Compiles the bench of build_name if needed and runs test_module
    against toplevel, in test_dir (the build folder by default)."""
    folder = compile_bench(toplevel, sources, build_name, parameters,
                           defines)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                *plusargs]
    data_file = None
    if COVERAGE:
        COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
        run_name = f"{build_name}.{Path(test_dir).name}" if test_dir \
            else build_name
        data_file = COVERAGE_DATA / f"{run_name}.{seed}.{uuid.uuid4().hex[:12]}.dat"
        plusargs.append(f"+verilator+coverage+file+{data_file}")
    env = {"SBQ_ROOT": str(ROOT)}
    env.update(extra_env or {})
    results = Runner().test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        testcase=testcase,
        test_filter=test_filter,
        seed=seed,
        build_dir=folder,
        test_dir=test_dir or folder,
        results_xml=results_xml,
        parameters=parameters or {},
        extra_env=env,
        plusargs=plusargs,
        timescale=("1ns", "1ps"),
        log_file=log_file,
    )
    if data_file is not None and not data_file.is_file():
        raise RuntimeError(f"no coverage data written by {build_name}")
    return results


def with_cover_points(sources):
    """Sources with the cover-point modules of their units, placed before the
    last file, which sets the language of the top level."""
    names = {Path(s).name for s in sources}
    binds = [str(path) for name, path in COVER_BINDS.items() if name in names]
    return list(sources[:-1]) + binds + list(sources[-1:])


async def pre_reset(dut, clock="clk_i", resets=("rst_ni",), controllers=()):
    """Clear every flop before the first clock edge.

    With random initial state a reset net may start low, and then driving it
    low makes no edge, so the flops keep random values until the first clock
    edge, where unreset logic such as a RAM wrapper already samples them. Each
    reset is therefore raised and lowered once while the clock is held low.

    A design with synchronous reset controllers (controllers: their instance
    names) starts as if its pins had been low for many cycles before the clock
    began: at time zero each controller is set to the reset state, and its
    output falls once so the flops of its domain are cleared. Later tests of
    the same simulation find the controllers in a defined state and only drive
    the pins. Start the clock afterwards with start_high=False.
    """
    from cocotb.triggers import Timer
    from cocotb.utils import get_sim_time

    if get_sim_time(unit="ps") > 0:
        controllers = ()

    getattr(dut, clock).value = 0
    for name in resets:
        getattr(dut, name).value = 1
    for name in controllers:
        unit = getattr(dut, name)
        unit.sync_q.value = 0
        unit.assert_q.value = (1 << len(unit.assert_q)) - 1
        unit.release_q.value = 0
        unit.fence_q.value = 1
        unit.reset_q.value = 1
    await Timer(1, unit="ps")
    for name in resets:
        getattr(dut, name).value = 0
    for name in controllers:
        getattr(dut, name).reset_q.value = 0
    await Timer(1, unit="ps")
