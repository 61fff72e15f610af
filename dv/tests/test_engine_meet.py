# =============================================================================
# test_engine_meet.py : engine abort requests around the result pulse
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_runner  # noqa: E402
import test_engine as engine_bench  # noqa: E402
from model.constants import ABORT_CYCLES, SCRUB_DIVISOR  # noqa: E402
from model.unionfind import Correction, decode  # noqa: E402

D_MAX = engine_bench.D_MAX
CFG = engine_bench.CFG
SCRUB_MAX = engine_bench.SCRUB_MAX

# Idle cycles before every dispatch, so that replays of one window start
# alike and an abort can be placed while the engine is idle
LEAD = 6

# Abort offsets from the result pulse of the first run
NEAR = range(-6, 5)

SETTLE = 8


# =============================================================================
# Replay of one window
# =============================================================================

async def replay(bench, desc, defects, abort_at=None):
    """Dispatches one window after LEAD idle cycles, streams its defects
    without bubbles and watches until the engine is idle and ready again
    after its result. abort_at is the cycle of a one-cycle abort request,
    counted from the dispatch cycle, and may be negative (engine idle
    before the dispatch) or fall after the result."""
    dut = bench.dut
    for _ in range(SCRUB_MAX):
        if int(dut.idle_o.value) and int(dut.ready_o.value):
            break
        await bench.tick()
        bench.check_quiet("before dispatch")
    else:
        raise engine_bench.Failure("engine never idle")

    # lead, with the abort while idle
    for n in range(-LEAD, 0):
        bench.drive(dut.abort_i, int(abort_at == n))
        await bench.tick()
        bench.check_quiet(f"while idle, {-n} cycles before the dispatch")
        if not int(dut.idle_o.value):
            raise engine_bench.Failure("idle_o fell with no dispatch")

    # dispatch
    bench.drive(dut.dispatch_valid_i, 1)
    bench.drive(dut.dispatch_i, bench.dispatch_word(desc))
    bench.drive(dut.abort_i, int(abort_at == 0))
    await bench.tick()
    start = bench.cycle
    if not int(dut.idle_o.value):
        raise engine_bench.Failure("idle_o low in the dispatch cycle")
    bench.check_quiet("in the dispatch cycle")
    bench.drive(dut.dispatch_valid_i, 0)

    beats = bench.defect_beats(defects)
    index = 0
    aborted_stream = False
    pulses = []
    corrections = []
    idle = None
    while True:
        upcoming = bench.cycle + 1 - start
        fire = abort_at is not None and upcoming == abort_at
        if fire and pulses == []:
            aborted_stream = True
        offer = index < len(beats) and not aborted_stream
        bench.drive(dut.defect_valid_i, int(offer))
        if offer:
            bench.drive(dut.defect_i, beats[index])
        bench.drive(dut.abort_i, int(fire))
        await bench.tick()
        now = bench.cycle - start

        if offer and int(dut.defect_ready_o.value):
            index += 1
        if int(dut.corr_valid_o.value):
            word = bench.corr_t.unpack(dut.corr_o.value.to_unsigned())
            corrections.append(Correction(
                word["layer"],
                word["plaq"]["i"] * CFG.HALF + word["plaq"]["jh"],
                word["slot"], word["committed"]))
        if int(dut.result_valid_o.value):
            pulses.append((now, bench.result_t.unpack(
                dut.result_o.value.to_unsigned())))
            idle = None
        elif pulses and idle is None and int(dut.idle_o.value) and \
                int(dut.ready_o.value):
            idle = now
        after = max(abort_at or 0, idle or 0)
        if idle is not None and now >= after + SETTLE:
            break
        if now > desc.limit + SCRUB_MAX + 256:
            raise engine_bench.Failure(
                f"no result and idle engine {now} cycles after dispatch "
                f"(pulses {[p for p, _ in pulses]}, abort {abort_at})")
    bench.drive(dut.abort_i, 0)
    bench.drive(dut.defect_valid_i, 0)
    return dict(pulses=pulses, idle=idle, corrections=corrections,
                consumed=index)


def seen_fields(run):
    """The result of a replay in the form EngineBench.compare takes."""
    cycle, result = run["pulses"][0]
    return dict(result, cycles=cycle)


# =============================================================================
# Outcomes
# =============================================================================

def expect_taken(name, desc, model, learned, run):
    """An ignored abort: one pulse in the learned cycle with the model's
    result, and idle again in the learned cycle."""
    problems = []
    cycles = [c for c, _ in run["pulses"]]
    if cycles != [learned["pulse"]]:
        problems.append(f"result pulses in cycles {cycles}, expected one in "
                        f"cycle {learned['pulse']} as without an abort")
        return problems
    seen = run["pulses"][0][1]
    if seen["aborted"]:
        problems.append("result carries the aborted bit")
    if seen["backstop"]:
        problems.append("backstop set")
    for field in engine_bench.RESULT_FIELDS:
        if seen[field] != getattr(model, field):
            problems.append(f"{field} 0x{seen[field]:x}, model "
                            f"0x{getattr(model, field):x}")
    expected = {c.key(): c.committed for c in model.corrections}
    got = {c.key(): c.committed for c in run["corrections"]}
    if len(got) != len(run["corrections"]) or got != expected:
        problems.append(f"{len(run['corrections'])} corrections differ from "
                        f"the model's {len(expected)}")
    if run["idle"] != learned["idle"]:
        problems.append(f"idle again in cycle {run['idle']}, "
                        f"{learned['idle']} without an abort")
    return problems


def expect_aborted(name, abort_at, idle_bound, run):
    """An abort that wins: one pulse with the aborted bit within
    AbortCycles of the request, then idle within the scrub bound."""
    problems = []
    cycles = [c for c, _ in run["pulses"]]
    if len(cycles) != 1:
        problems.append(f"result pulses in cycles {cycles}, expected one")
        return problems
    cycle, seen = run["pulses"][0]
    if not seen["aborted"]:
        problems.append(f"result in cycle {cycle} without the aborted bit")
    if seen["backstop"]:
        problems.append("backstop set")
    if not abort_at < cycle <= abort_at + ABORT_CYCLES:
        problems.append(f"aborted result in cycle {cycle}, abort in cycle "
                        f"{abort_at}, AbortCycles {ABORT_CYCLES}")
    if run["idle"] is None or run["idle"] - abort_at > idle_bound:
        problems.append(f"idle again in cycle {run['idle']}, abort in cycle "
                        f"{abort_at}, bound {idle_bound}")
    return problems


def meet_windows(rng):
    """Windows of several sizes per distance (one or two defects, a few,
    many), one of each kind, and one that overflows."""
    out = []
    for d in engine_bench.distances()[:2]:
        for kind, low, high, rate in (("A", 1, 2, 0.05), ("B", 3, 6, 0.15),
                                      ("F", 8, 400, 0.3),
                                      ("A0", 5, 400, 0.2)):
            while True:
                desc, defects = engine_bench.synthetic_window(
                    rng, kind, d, rate, limit=5000)
                if low <= len(defects) <= high:
                    out.append((desc, defects))
                    break
        while True:
            desc, defects = engine_bench.synthetic_window(rng, "A", d, 0.2)
            full = decode(desc, defects, D_MAX)
            low = engine_bench.least_limit(desc, defects)
            if full.steps > low + 100:
                out.append((desc.replace(limit=(low + full.steps) // 2),
                            defects))
                break
    return out


# =============================================================================
# Test
# =============================================================================

@cocotb.test()
async def test_abort_meets_result(dut):
    """Each window runs once to learn the cycle of its result pulse and of
    idle_o after its scrub, then again with one abort request at every
    cycle from six before that pulse to four after it, in the middle and
    at the end of the scrub, in the first cycles of idle after it and in
    the idle cycles before the dispatch. An abort before the pulse wins,
    and one in the pulse cycle or later, or while idle or scrubbing, is
    ignored. An abort in the dispatch cycle is run and logged only."""
    bench, rng = await engine_bench.new_bench(dut, 20)
    depth = (CFG.LAYERS_MAX + 1) * CFG.VPL
    idle_bound = ABORT_CYCLES + -(-depth // SCRUB_DIVISOR) + 8
    failures = []
    tally = dict(windows=0, runs=0, won=0, ignored=0)
    for number, (desc, defects) in enumerate(meet_windows(rng)):
        name = (f"window {number} {'ABF'[desc.kind]} d={desc.d} "
                f"defects={len(defects)} limit={desc.limit}")
        model = decode(desc, defects, D_MAX)

        # learn, twice, and check against the model
        learned = None
        for _ in range(2):
            run = await replay(bench, desc, defects)
            if len(run["pulses"]) != 1:
                failures.append(f"{name}: pulses {run['pulses']} with no "
                                "abort")
                break
            bench.compare(name, desc, defects, seen_fields(run),
                          run["corrections"], model)
            now = dict(pulse=run["pulses"][0][0], idle=run["idle"])
            if learned is not None and now != learned:
                failures.append(f"{name}: replay not repeatable, {learned} "
                                f"then {now}")
            learned = now
        if learned is None:
            continue
        pulse, idle = learned["pulse"], learned["idle"]
        bench.log.info("%s: result pulse in cycle %d, idle in cycle %d",
                       name, pulse, idle)

        # abort cycles from the dispatch, with the outcome stated
        plan = [(pulse + o, "wins" if o < 0 else "ignored") for o in NEAR]
        plan += [((pulse + idle) // 2, "ignored"), (idle - 1, "ignored"),
                 (idle, "ignored"), (idle + 3, "ignored")]
        plan += [(-LEAD, "ignored"), (-1, "ignored"), (0, "logged")]
        for abort_at, outcome in plan:
            run = await replay(bench, desc, defects, abort_at)
            tally["runs"] += 1
            where = (f"{name}: abort in cycle {abort_at} (pulse {pulse}, "
                     f"idle {idle})")
            if outcome == "wins":
                problems = expect_aborted(name, abort_at, idle_bound, run)
                tally["won"] += 1
            elif outcome == "ignored":
                problems = expect_taken(name, desc, model, learned, run)
                tally["ignored"] += 1
            else:
                problems = []
                bench.log.info("%s: pulses %s, idle %s", where,
                               [(c, r["aborted"]) for c, r in run["pulses"]],
                               run["idle"])
            if outcome == "wins" and not problems:
                bench.log.info("%s: aborted result in cycle %d", where,
                               run["pulses"][0][0])
            if problems:
                text = f"{where}: " + "; ".join(problems)
                bench.log.error("seed %d %s", bench.seed, text)
                failures.append(text)
            waited = await bench.wait_ready()
            if waited > 0 and outcome == "ignored" and abort_at >= pulse:
                failures.append(f"{where}: not ready again at the end of "
                                "the replay")
        tally["windows"] += 1

    bench.log.info("abort meets result: %s, %d failing", tally,
                   len(failures))
    bench.finish()
    assert not failures, (f"seed {bench.seed}: {len(failures)} outcomes "
                          "differ from the engine protocol: "
                          + " | ".join(failures[:6]))


# =============================================================================
# Builds
# =============================================================================

# Runs on the engine bench's builds, so it shares their worker
@pytest.mark.xdist_group("test_engine.py")
@pytest.mark.parametrize("d_max", [3, 5])
def test_engine_meet(d_max):
    build = f"engine_d{d_max}"
    dump = sbq_runner.build_dir(build) / "meet_failures.jsonl"
    if dump.exists():
        dump.unlink()
    env = {"SBQ_DMAX": str(d_max), "SBQ_ENGINES": "4", "SBQ_SEED": "1",
           "SBQ_FAILURE_DUMP": str(dump)}
    try:
        sbq_runner.run(
            "sbq_engine_tb", engine_bench.engine_sources(),
            "test_engine_meet", build,
            parameters={"DMax": d_max, "NumEngines": 4}, seed=1,
            extra_env=env)
    except (SystemExit, RuntimeError) as exc:
        raise AssertionError(f"abort meeting tests failed at D_MAX = "
                             f"{d_max}; failing windows in {dump}") from exc
