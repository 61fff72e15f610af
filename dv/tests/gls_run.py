# =============================================================================
# gls_run.py : gate-level run of the top netlist in Icarus
# =============================================================================

import argparse
import os
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_runner  # noqa: E402
from sbq_env import (  # noqa: E402
    CLOCK_PS, RESET_GRACE, Bench, base_seed, generate, run_experiments,
    scaled_cfg)


# Control outputs that must be known once the resets have been released.
CONTROL_OUTPUTS = ("s_axis_syn_tready", "m_axis_cmt_tvalid", "flip_strobe_o",
                   "pready_o", "pslverr_o", "irq_o")

# The pins are held low this many cycles from the start, several times what
# the reset controllers need from any state (synchronizer, fence, flop).
RESET_CYCLES = 4 * RESET_GRACE

# Cycles after the release of both pins in which the outputs are watched
# before the experiment starts.
WATCH_CYCLES = 2 * RESET_GRACE


def unknown(dut, names):
    """Names of the ports whose value holds an X or Z bit."""
    return [name for name in names
            if not set(str(getattr(dut, name).value)) <= set("01")]


class NetlistBench(Bench):
    """The top-level bench on a netlist. Every input is driven from time
    zero, every flop starts at X and nothing inside the netlist is
    touched."""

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
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_PS, unit="ps").start(
            start_high=False))

        for _ in range(RESET_GRACE):
            await FallingEdge(dut.clk_i)
        for _ in range(RESET_CYCLES):
            await FallingEdge(dut.clk_i)
        still = unknown(dut, CONTROL_OUTPUTS)
        if still:
            dut._log.info("unknown after %d cycles with both pins low: %s",
                          RESET_CYCLES, ", ".join(still))

        dut.rst_ni.value = 1
        dut.presetn_i.value = 1
        for cycle in range(WATCH_CYCLES):
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            still = unknown(dut, CONTROL_OUTPUTS)
            if still and cycle >= RESET_GRACE:
                raise AssertionError(
                    f"{cycle} cycles after the reset pins rose, unknown "
                    f"control outputs: {', '.join(still)}")
        await FallingEdge(dut.clk_i)
        dut._log.info("every control output known %d cycles after reset",
                      WATCH_CYCLES)

        # The bench's cycle count starts at this falling edge, with the
        # pins already high.
        self.t_start = int(get_sim_time(unit="ps"))
        self.pins = {"core": [(-1, 0)], "apb": [(-1, 0)]}
        self.pin_level = {"core": 1, "apb": 1}
        self.last_fall = {"core": -1, "apb": -1}
        self.last_rise = {"core": 0, "apb": 0}
        self.task = cocotb.start_soon(self._main())
        await self.wait_cycle(1)
        await self.wait_core_ready()


@cocotb.test()
async def test_gls_reset_from_x(dut):
    """From X, with only the pins driven: every control output known after
    the reset pins rise."""
    bench = await NetlistBench.create(dut, base_seed(1) * 1000, "from_x")
    bench.task.cancel()


async def run_gls_experiment(dut, distance, rounds, seed):
    """From X, a short experiment at one distance with every record
    exactly L after its close and equal to the model, and the control
    outputs known throughout."""
    bench = await NetlistBench.create(dut, seed, f"test_gls_d{distance}")
    bench.sb.full_limit = True
    xcfg = scaled_cfg(distance)
    exp = generate(distance, rounds, 0.02, seed=seed)
    await run_experiments(bench, [(xcfg, exp)])
    await bench.check_counters()
    still = unknown(dut, CONTROL_OUTPUTS)
    if still:
        bench.fail(f"unknown control outputs at the end: {', '.join(still)}")
    assert bench.sb.tally["experiments"] == 1
    assert bench.sb.tally["records"] >= 2
    bench.log.info("%d records, each exactly L after its close",
                   bench.sb.tally["records"])


@cocotb.test()
async def test_gls_d3(dut):
    """A d = 3 experiment on the netlist."""
    await run_gls_experiment(dut, 3, 13, base_seed(1) * 1000 + 1)


@cocotb.test(skip=int(os.environ.get("SBQ_DMAX", "3")) < 5)
async def test_gls_d5(dut):
    """A d = 5 experiment on the netlist of a build with D_MAX 5 or more."""
    await run_gls_experiment(dut, 5, 21, base_seed(1) * 1000 + 2)


def main():
    parser = argparse.ArgumentParser(
        description="Gate-level run of a top netlist in Icarus, from X.")
    parser.add_argument("--netlist", required=True, nargs="+",
                        help="netlist of sbq_top from the layout flow, and "
                             "those of its hardened blocks")
    parser.add_argument("--dmax", type=int, required=True)
    parser.add_argument("--engines", type=int, required=True)
    parser.add_argument("--models", nargs="*", default=[],
                        help="behavioural models of the macros used")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    flow = os.environ.get("FLOW_HOME")
    if not flow:
        print("FLOW_HOME is not set")
        return 1
    cells = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    libraries = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    netlists = [Path(n).resolve() for n in args.netlist]
    for path in netlists + libraries + [Path(m) for m in args.models]:
        if not path.is_file():
            print(f"missing {path}")
            return 1

    build = f"gls_top_d{args.dmax}_e{args.engines}"
    build_dir = sbq_runner.BUILD / build
    testcases = ["test_gls_reset_from_x", "test_gls_d3"]
    if args.dmax >= 5:
        testcases.append("test_gls_d5")
    runner = get_runner("icarus")
    runner.build(
        sources=[str(n) for n in netlists] + [str(p) for p in libraries]
        + args.models,
        hdl_toplevel="sbq_top",
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=True,
    )
    results = runner.test(
        test_module="gls_run",
        hdl_toplevel="sbq_top",
        testcase=testcases,
        seed=args.seed,
        build_dir=build_dir,
        test_dir=build_dir,
        extra_env={"SBQ_ROOT": str(sbq_runner.ROOT),
                   "SBQ_DMAX": str(args.dmax),
                   "SBQ_ENGINES": str(args.engines),
                   "SBQ_SEED": str(args.seed), "SBQ_BUILD": build,
                   "SBQ_GLS_NETLIST": str(netlists[0])},
    )
    tests, failed = get_results(results)
    print(f"gate-level run: {tests} tests, {failed} failed, netlists "
          + ", ".join(n.name for n in netlists))
    return 1 if failed or tests < len(testcases) else 0


if __name__ == "__main__":
    sys.exit(main())
