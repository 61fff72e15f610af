# =============================================================================
# test_top_dense.py : dense d = 11 experiments through the engine pool
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sbq_env import Bench, base_seed, generate  # noqa: E402
from sbq_top_build import TopBuilds  # noqa: E402
from model.experiment import XCfg  # noqa: E402
from model.noise import detection_layers  # noqa: E402
from model.windows import decode_all, plan  # noqa: E402

D_MAX = int(os.environ.get("SBQ_DMAX", "11"))
ENGINES = int(os.environ.get("SBQ_ENGINES", "4"))
ROUNDS = 2 * 22 + 3
PERIOD = 480

# Experiments picked by choose() below (python3 test_top_dense.py) among
# seeds 1 to 60 at noise rates of 1 % to 2.5 %: the deepest finds and the
# most fusions in one pass where at most a quarter of the windows overflow
# at BUDGET. Each has a find of three links, 204 and 192 fusions in one pass
# and one overflow window of eight.
DENSE = [(37, 0.015), (29, 0.015)]


# =============================================================================
# Choice of the experiments
# =============================================================================

def model_windows(seed, rate, xcfg=XCfg()):
    exp = generate(xcfg.d, ROUNDS, rate, seed=seed)
    layers = detection_layers(xcfg.d, exp.packets, xcfg.init_basis,
                              xcfg.readout_basis, D_MAX)
    windows = plan(xcfg.d, xcfg.c, xcfg.u, ROUNDS, xcfg.init_basis,
                   xcfg.readout_basis, True, xcfg.w_space, xcfg.w_time,
                   xcfg.budget)
    return decode_all(windows, layers, D_MAX)


def density(seed, rate):
    """Deepest find, most fusions in one pass and overflow count over the
    windows of one experiment."""
    windows = model_windows(seed, rate)
    return (max(w.result.deepest_find for w in windows),
            max(w.result.most_fusions for w in windows),
            sum(w.result.overflow for w in windows), len(windows))


def choose(seeds=range(1, 61),
           rates=(0.01, 0.012, 0.015, 0.018, 0.02, 0.025), count=2):
    rows = []
    for rate in rates:
        for seed in seeds:
            depth, fusions, overflow, total = density(seed, rate)
            if 4 * overflow <= total:
                rows.append((depth, fusions, -overflow, seed, rate))
    rows.sort(reverse=True)
    return rows[:count]


# =============================================================================
# Test
# =============================================================================

@cocotb.test()
async def test_dense_pool(dut):
    """Dense experiments at the real round period on every engine: every
    record at exactly L and equal to the model, no backstop, no mismatch
    and no engine retired."""
    bench = await Bench.create(dut, base_seed(1) * 1000 + 1, "test_dense_pool")
    bench.sb.full_limit = True
    xcfg = XCfg()
    await bench.configure(xcfg)
    for seed, rate in DENSE:
        exp = generate(xcfg.d, ROUNDS, rate, seed=seed)
        bench.send_experiment(exp, xcfg, period=PERIOD)
        await bench.drain()
    await bench.check_counters()
    retired = await bench.read("ENG_RETIRED")
    if retired:
        bench.fail(f"ENG_RETIRED 0x{retired:x} after dense windows on "
                   "healthy engines")
    tally = bench.sb.tally
    bench.log.info("dense experiments: %s", tally)
    if tally["experiments"] != len(DENSE):
        bench.fail(f"{tally['experiments']} experiments checked, "
                   f"{len(DENSE)} sent")


# Tests that fail on the current RTL, with their known issues
KNOWN_ISSUES = {}

BUILDS = TopBuilds("test_top_dense", {
    "default": (11, 4, ["test_dense_pool"]),
}, known=KNOWN_ISSUES)

globals().update(BUILDS.pytest_functions())


if __name__ == "__main__":
    for row in choose():
        print(row)
