# =============================================================================
# test_engine_smoke.py : engine step costs, abort and shared stream
# =============================================================================

import fcntl
import os
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import sbq_runner  # noqa: E402
from model.constants import (ABORT_CYCLES, COST_FINISH, COST_FUSE,  # noqa: E402
                             COST_LOAD, COST_START, COST_STOP, COST_VISIT,
                             MODE_COSTS, PKG, SCRUB_DIVISOR)
from model.unionfind import decode  # noqa: E402
import test_engine as bench_lib  # noqa: E402

D_MAX = bench_lib.D_MAX
CFG = bench_lib.CFG

# engine states, as encoded in sbq_engine_ctrl
ST_IDLE, ST_START, ST_LOAD, ST_DECIDE, ST_PASS, ST_FUSE_WAIT, ST_PEEL = (
    1, 2, 3, 4, 5, 6, 7)
ST_FINISH = 8

# peeling unit phases, as encoded in sbq_peel
PH_WALK, PH_PEEL = 1, 2

# Costs of the step rule that the measurement splits apart, read from the
# package as the model reads the others
COST_GROW_PASS = PKG["CostGrowPass"]
COST_FUSE_PASS = PKG["CostFusePass"]
COST_LINK = PKG["CostLink"]

# cycles per frontier vertex, fusion and peeled edge that the engine must reach
RATE_TARGET = 2.0
PEEL_TARGET = 2.0

# per-edge fault rates of the circuit-mode windows
CIRCUIT_RATES = (0.001, 0.003, 0.006, 0.012, 0.02)

SCRUB_CHUNK = -(-(CFG.LAYERS_MAX + 1) * CFG.VPL // SCRUB_DIVISOR)


# =============================================================================
# Phase monitor
# =============================================================================

class PhaseMonitor:
    """Splits the cycles of a window into load, growth passes and peeling.

    Every sample is the state the engine is in for one cycle. A pass runs
    from its decision cycle to the next decision, and its counts are read
    from the engine when it is decided on: visits, the links charged to
    them, decided fusion entries, their charge (with the fusion pass start
    when there was an entry) and whether a check stopped it. The cycles in
    which the frontier is walked are counted apart from the fusion tail.

    The peeling unit's own phase splits the peel cycles further: the walk
    over the tree-edge list that finds the first leaves, and the peel phase
    that pops leaves and removes edges until the unit is done."""

    def __init__(self, dut):
        self.dut = dut
        self.running = False
        self.reset()

    def reset(self):
        self.load = 0
        self.passes = []
        self.peel = 0
        self.trees = 0
        self.peel_charge = 0
        self.leaf_search = 0
        self.peel_alone = 0
        self.peeled = 0
        self.pass_cycles = None
        self.walk_cycles = None
        self.accepts = []

    async def run(self):
        engine = self.dut.u_engine
        ctrl = engine.u_ctrl
        peel = engine.u_peel
        previous = ST_IDLE
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            state = int(ctrl.state_q.value)
            if self.running:
                if state in (ST_START, ST_LOAD):
                    self.load += 1
                elif state == ST_DECIDE:
                    if previous == ST_FUSE_WAIT:
                        self.passes.append(dict(
                            cycles=self.pass_cycles, walk=self.walk_cycles,
                            visits=int(engine.pass_visits.value),
                            links=int(engine.pass_links.value),
                            fusions=int(ctrl.pass_fusions.value),
                            fuse_charge=int(ctrl.fuse_charge_q.value),
                            stopped=int(ctrl.overflow_q.value),
                            accepts=self.accepts))
                    self.pass_cycles = 1
                    self.walk_cycles = 1
                    self.accepts = []
                    self.peel = 1
                elif state in (ST_PASS, ST_FUSE_WAIT):
                    self.pass_cycles += 1
                    self.walk_cycles += int(engine.u_grow.growing_q.value)
                    if int(engine.u_grow.eval_accept.value):
                        self.accepts.append((self.pass_cycles, int(
                            engine.u_grow.eval_links.value)))
                elif state in (ST_PEEL, ST_FINISH):
                    self.peel += 1
                    self.trees = int(ctrl.tree_count_q.value)
                    self.peel_charge = int(ctrl.peel_q.value)
                    phase = int(peel.phase_q.value)
                    self.leaf_search += phase == PH_WALK
                    self.peel_alone += phase == PH_PEEL
                    self.peeled += int(peel.remove.value)
            previous = state


async def measured(bench, monitor, rng, desc, defects):
    monitor.reset()
    monitor.running = True
    seen, corr = await bench.run_window(desc, defects, rng, gap=0.0, settle=1)
    monitor.running = False
    bench.compare("measure", desc, defects, seen, corr)
    return seen


def fit(rows, cycles):
    return np.linalg.lstsq(np.array(rows, float), np.array(cycles, float),
                           rcond=None)[0]


# =============================================================================
# Step costs
# =============================================================================

@cocotb.test()
async def test_step_costs(dut):
    """Cycles of every step kind against its cost, per distance."""
    bench, rng = await bench_lib.new_bench(dut, 77)
    monitor = PhaseMonitor(dut)
    cocotb.start_soon(monitor.run())
    windows = int(os.environ.get("SBQ_SMOKE_WINDOWS", "10"))

    # one lone defect in the bulk saturates six edges in one visit
    d = min(5, D_MAX)
    desc, _ = bench_lib.synthetic_window(rng, "A", d, 0.0)
    desc = desc.replace(w_space=2, w_time=2, limit=5000)
    geo = bench_lib.Geometry(d, D_MAX, desc.basis)
    bulk = geo.plaq_p[len(geo.plaq_p) // 2]
    await measured(bench, monitor, rng, desc, [(desc.layers // 2, bulk)])
    assert sum(p["fusions"] for p in monitor.passes) >= 6

    def phen_window(n, d):
        rate = float(rng.choice([0.002, 0.005, 0.01, 0.02, 0.05]))
        kind = "ABF"[n % 3]
        desc, defects = bench_lib.synthetic_window(rng, kind, d, rate)
        desc = desc.replace(w_space=int(rng.choice([1, 2, 3])),
                            w_time=int(rng.choice([1, 2, 3])))
        return desc, defects, bench_lib.least_limit(desc, defects)

    await step_costs(dut, bench, rng, monitor, windows, phen_window)


@cocotb.test()
async def test_step_costs_circuit(dut):
    """Cycles of every step kind against its cost in circuit mode, per
    distance, on windows of the circuit engine bench with their slabs."""
    import test_engine_circuit as circuit_lib
    bench, rng = await circuit_lib.new_bench(dut, 78)
    monitor = PhaseMonitor(dut)
    cocotb.start_soon(monitor.run())
    windows = int(os.environ.get("SBQ_SMOKE_WINDOWS", "10"))

    def circuit_window(n, d):
        rate = float(rng.choice(CIRCUIT_RATES))
        kind = "ABF"[n % 3]
        desc, defects, _ = circuit_lib.circuit_window(rng, kind, d, rate)
        return desc, defects, circuit_lib.least_limit(desc, defects)

    await step_costs(dut, bench, rng, monitor, windows, circuit_window,
                     "circuit ")


async def step_costs(dut, bench, rng, monitor, windows, make_window,
                     label=""):
    """Windows from make_window(n, d) at every distance, with the cycles
    of each step kind fitted against its count and checked against its
    cost and against the rate targets."""
    problems = []
    for d in [x for x in (5, 7, 11, 17) if x <= D_MAX]:
        where = f"{label}d={d}"
        walk_rows, walk_cycles, tail_rows, tail_cycles = [], [], [], []
        peel_rows, peel_cycles = [], []
        search_rows, search_cycles = [], []
        alone_rows, alone_cycles = [], []
        links_seen = 0
        # Visit spacing: cycles from one visit to the next, over all visits
        # and over those whose lookup and the one before followed no link,
        # which is the pipeline's own rate
        spacing = [0, 0]
        plain = [0, 0]
        worst = dict(walk=-10**9, tail=-10**9, turn=-10**9, stop=-10**9,
                     load=-10**9, finish=-10**9)
        for n in range(windows):
            desc, defects, low = make_window(n, d)
            # every fourth window is stopped by its work limit
            full = decode(desc, defects, D_MAX)
            if n % 4 == 3 and full.steps > low + 8:
                desc = desc.replace(limit=int(rng.integers(low, full.steps)))
            seen = await measured(bench, monitor, rng, desc, defects)
            model = decode(desc, defects, D_MAX)
            # a slab word costs a step of its own in circuit mode
            slab = MODE_COSTS[desc.graph]["CostSlab"] * model.counts.slab
            worst["load"] = max(worst["load"], monitor.load - COST_LOAD
                                * model.counts.loads - slab)
            for rec in monitor.passes:
                # Cycles over the charge of the visits and of the entries,
                # with the pass starts left out: the walk against
                # CostGrowPass, the fusion tail against CostFusePass.
                walk_over = rec["walk"] - COST_VISIT * rec["visits"] \
                    - COST_LINK * rec["links"]
                entry_charge = rec["fuse_charge"] - (
                    COST_FUSE_PASS if rec["fusions"] else 0)
                tail_over = rec["cycles"] - rec["walk"] - entry_charge
                turn = walk_over + tail_over
                links_seen += rec["links"] + (entry_charge - COST_FUSE
                                              * rec["fusions"]) // COST_LINK
                if rec["stopped"]:
                    charged = (COST_GROW_PASS if rec["visits"] else 0) + (
                        COST_FUSE_PASS if rec["fusions"] else 0) + COST_STOP
                    worst["stop"] = max(worst["stop"], turn - charged)
                    continue
                walk_rows.append([1, rec["visits"], rec["links"]])
                for (before, links_before), (at, links) in zip(
                        rec["accepts"], rec["accepts"][1:]):
                    spacing[0] += at - before
                    spacing[1] += 1
                    if links_before == 0 and links == 0:
                        plain[0] += at - before
                        plain[1] += 1
                walk_cycles.append(rec["walk"])
                tail_rows.append([1, rec["fusions"]])
                tail_cycles.append(rec["cycles"] - rec["walk"])
                worst["walk"] = max(worst["walk"], walk_over)
                if rec["fusions"]:
                    worst["tail"] = max(worst["tail"], tail_over)
                worst["turn"] = max(worst["turn"], turn - (
                    COST_FUSE_PASS if rec["fusions"] else 0))
            peel_rows.append([1, monitor.trees])
            peel_cycles.append(monitor.peel)
            search_rows.append([1, monitor.trees])
            search_cycles.append(monitor.leaf_search)
            alone_rows.append([1, monitor.peeled])
            alone_cycles.append(monitor.peel_alone)
            if not model.overflow and monitor.peeled != monitor.trees:
                problems.append(f"{where} window {n}: {monitor.peeled} edges "
                                f"peeled of {monitor.trees}")
            # the result register adds one cycle to the peel phase
            worst["finish"] = max(worst["finish"], monitor.peel + 1
                                  - monitor.peel_charge)
            if seen["cycles"] > model.steps:
                problems.append(f"{where} window {n}: {seen['cycles']} cycles "
                                f"> {model.steps} steps")
        walk_start, visit_fit, visit_link = fit(walk_rows, walk_cycles)
        visit_all = spacing[0] / max(spacing[1], 1)
        visit = plain[0] / max(plain[1], 1)
        tail_start, fuse = fit(tail_rows, tail_cycles)
        start, tree = fit(peel_rows, peel_cycles)
        search_start, search = fit(search_rows, search_cycles)
        alone_start, alone = fit(alone_rows, alone_cycles)
        peeled = sum(r[1] for r in alone_rows)
        dut._log.info(
            "%s: %d tree edges, %d peeled; per tree edge %.2f (leaf search "
            "and peel), leaf search %.2f (start %.1f), peel alone %.2f per "
            "peeled edge (start %.1f), %d peel-phase cycles in all (%.2f per "
            "peeled edge)", where, sum(r[1] for r in peel_rows), peeled, tree,
            search, search_start, alone, alone_start, sum(alone_cycles),
            sum(alone_cycles) / max(peeled, 1))
        dut._log.info(
            "%s: %d passes, %d visits, %d fusions, %d links charged; "
            "%.2f cycles per frontier vertex (%.2f with the lookups of "
            "links), fit "
            "per frontier vertex %.2f and per link of its lookup %.2f (walk "
            "start %.1f), per fusion %.2f "
            "(tail %.1f); worst walk over its visits %d and fusion tail over "
            "its entries %d (CostGrowPass %d, CostFusePass %d), worst "
            "turnaround of a pass without entries %d, worst stopped pass over "
            "its charge %d; worst start and load %d (CostStart %d), worst "
            "peel start and result %d (CostFinish %d)", where, len(walk_rows),
            sum(r[1] for r in walk_rows), sum(r[1] for r in tail_rows),
            links_seen, visit, visit_all, visit_fit, visit_link, walk_start,
            fuse,
            tail_start,
            worst["walk"],
            worst["tail"], COST_GROW_PASS, COST_FUSE_PASS, worst["turn"],
            worst["stop"], worst["load"], COST_START, worst["finish"],
            COST_FINISH)
        # rates to the two decimals reported
        if round(visit, 2) > RATE_TARGET:
            problems.append(f"{where}: {visit:.2f} cycles per frontier vertex")
        if round(fuse, 2) > RATE_TARGET:
            problems.append(f"{where}: {fuse:.2f} cycles per fusion")
        if alone > PEEL_TARGET:
            problems.append(f"{where}: peel alone {alone:.2f} cycles per edge")
        if worst["walk"] > COST_GROW_PASS:
            problems.append(f"{where}: walk {worst['walk']} over its visits")
        if worst["tail"] > COST_FUSE_PASS:
            problems.append(f"{where}: fusion tail {worst['tail']} over its "
                            "entries")
        if worst["turn"] > COST_GROW_PASS:
            problems.append(f"{where}: pass turnaround {worst['turn']}")
        if worst["stop"] > 0:
            problems.append(f"{where}: stopped pass {worst['stop']} cycles "
                            "over")
        if worst["load"] > COST_START:
            problems.append(f"{where}: start and load {worst['load']}")
        if worst["finish"] > COST_FINISH:
            problems.append(f"{where}: peel start and result "
                            f"{worst['finish']}")
    assert not problems, "; ".join(problems)
    bench.finish()


# =============================================================================
# Abort in every phase
# =============================================================================

async def aborted_window(bench, rng, desc, defects, phase, delay):
    """Dispatch, stream every beat, and abort `delay` cycles into `phase`.

    The source keeps streaming after the abort, as the other copies of a
    window would take it, so the engine must keep taking the beats. Returns
    a list of problems."""
    dut = bench.dut
    ctrl = dut.u_engine.u_ctrl
    for _ in range(bench_lib.SCRUB_MAX):
        if int(dut.idle_o.value):
            break
        await bench.tick()
    bench.drive(dut.dispatch_valid_i, 1)
    bench.drive(dut.dispatch_i, bench.dispatch_word(desc))
    await bench.tick()
    bench.drive(dut.dispatch_valid_i, 0)
    beats = bench.defect_beats(defects)
    index = 0
    in_phase = 0
    abort_cycle = result_cycle = idle_cycle = None
    stream_end = None
    problems = []
    while True:
        if index < len(beats):
            bench.drive(dut.defect_valid_i, 1)
            bench.drive(dut.defect_i, beats[index])
        else:
            bench.drive(dut.defect_valid_i, 0)
        fire = abort_cycle is None and in_phase >= delay
        bench.drive(dut.abort_i, int(fire))
        await bench.tick()
        if fire:
            abort_cycle = bench.cycle
            left = len(beats) - index
        if index < len(beats) and int(dut.defect_ready_o.value):
            index += 1
            if index == len(beats):
                stream_end = bench.cycle
        if int(ctrl.state_q.value) in phase:
            in_phase += 1
        if int(dut.result_valid_o.value):
            if result_cycle is not None:
                problems.append("second result")
            result_cycle = bench.cycle
            result = bench.result_t.unpack(dut.result_o.value.to_unsigned())
            if abort_cycle is not None and result_cycle > abort_cycle and \
                    not result["aborted"]:
                problems.append("result without the aborted flag")
        if (result_cycle is not None and idle_cycle is None
                and int(dut.idle_o.value)):
            idle_cycle = bench.cycle
        if idle_cycle is not None and index == len(beats):
            break
        if bench.cycle > 200000:
            problems.append("no idle engine")
            break
    bench.drive(dut.abort_i, 0)
    bench.drive(dut.defect_valid_i, 0)
    await bench.tick()
    if abort_cycle is None or result_cycle <= abort_cycle:
        return problems, False
    if result_cycle - abort_cycle > ABORT_CYCLES:
        problems.append(f"aborted result {result_cycle - abort_cycle} cycles "
                        "after the abort")
    if idle_cycle - abort_cycle > ABORT_CYCLES + SCRUB_CHUNK + 8:
        problems.append(f"idle {idle_cycle - abort_cycle} cycles after the "
                        "abort")
    # the rest of the stream goes at one beat per cycle
    if stream_end is not None and abort_cycle < stream_end:
        if stream_end - abort_cycle > left + 1:
            problems.append("the aborted engine held the stream")
    return problems, True


@cocotb.test()
async def test_abort_phases(dut):
    """Abort in load, growth, fusion and peeling, then a checked window."""
    bench, rng = await bench_lib.new_bench(dut, 78)
    d = D_MAX if D_MAX <= 11 else 11
    phases = [("load", (ST_START, ST_LOAD)), ("growth", (ST_PASS,)),
              ("fusion", (ST_FUSE_WAIT,)), ("peeling", (ST_PEEL,)),
              ("peel end", (ST_PEEL, ST_FINISH))]
    hits = 0
    for name, phase in phases:
        for _ in range(3):
            desc, defects = bench_lib.synthetic_window(rng, "A", d, 0.03)
            delay = int(rng.integers(0, 4 if name == "peel end" else 12))
            problems, hit = await aborted_window(bench, rng, desc, defects,
                                                 phase, delay)
            hits += hit
            if problems:
                bench.report(f"abort in {name} after {delay}", desc, defects,
                             decode(desc, defects, D_MAX),
                             {k: 0 for k in bench_lib.RESULT_FIELDS
                              + ("cycles",)}, [], problems)
            desc2, defects2 = bench_lib.synthetic_window(rng, "B", d, 0.01)
            await bench_lib.check_window(bench, rng, f"after abort in {name}",
                                         desc2, defects2)
    assert hits >= 10
    bench.finish()


# =============================================================================
# Builds
# =============================================================================

# The largest build measures every distance; the engine bench covers the rest.
# Each cocotb test is its own pytest case, so one can be picked with -k.
@pytest.mark.parametrize("testcase", ["test_step_costs",
                                      "test_step_costs_circuit",
                                      "test_abort_phases"])
@pytest.mark.parametrize("d_max", [17])
def test_engine_smoke(d_max, testcase):
    # the engine bench's own model of this D_MAX, compiled once for both
    build = f"engine_d{d_max}"
    dump = sbq_runner.build_dir(build) / f"engine_failures_{testcase}.jsonl"
    if dump.exists():
        dump.unlink()
    # The cases share one build. Without --dist loadgroup two workers could
    # build it at once, so a lock keeps them one after the other.
    lock = sbq_runner.build_dir(build) / "build.lock"
    with lock.open("w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        sbq_runner.run(
            "sbq_engine_tb", bench_lib.engine_sources(), "test_engine_smoke",
            build, parameters={"DMax": d_max, "NumEngines": 4},
            testcase=testcase,
            extra_env={"SBQ_DMAX": str(d_max), "SBQ_ENGINES": "4",
                       "SBQ_SEED": "1", "SBQ_WINDOWS": "4",
                       "SBQ_SMOKE_WINDOWS": "10",
                       "SBQ_FAILURE_DUMP": str(dump)})
