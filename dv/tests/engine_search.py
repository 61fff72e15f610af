#!/usr/bin/env python3
# =============================================================================
# engine_search.py : model search of dense windows for the engine bench
# =============================================================================

"""Dense windows at several D_MAX are decoded by the model, the windows with
the deepest finds and the most fusions per pass are written as case files,
and those run back to back on the engine bench, where the cycles of every
window must stay within its step count and the backstop must never fire."""

import argparse
import json
import os
import sys
from multiprocessing import Pool
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

from model.constants import (  # noqa: E402
    COST_FINISH, COST_LOAD, COST_START, DISPATCH_SLACK)
from model.geometry import Geometry  # noqa: E402
from model.unionfind import decode  # noqa: E402
from model.windows import (  # noqa: E402
    descriptor_a, descriptor_b, descriptor_f)

ROOT = HERE.parents[1]
KINDS = ("A", "A0", "B", "F", "R")
SPACE_WEIGHTS = (2, 2, 1, 3, 15)
TIME_WEIGHTS = (2, 2, 1, 4, 15)
WIN_ENTRIES = 16


# =============================================================================
# Windows
# =============================================================================

def random_mask(rng, geo, rate):
    return sum(1 << p for p in geo.plaq_p if rng.random() < rate)


def pick_weights(rng):
    if rng.random() < 0.25:
        return int(rng.integers(1, 16)), int(rng.integers(1, 16))
    return int(rng.choice(SPACE_WEIGHTS)), int(rng.choice(TIME_WEIGHTS))


def descriptor(rng, kind, d, rate, **common):
    """A descriptor of one window kind, as the engine bench draws them."""
    basis = int(rng.integers(2))
    init = int(rng.integers(2))
    geo = Geometry(d, common.pop("d_max"), basis)
    if rng.random() < 0.6:
        c = u = d
    else:
        c, u = (int(x) for x in rng.integers(1, d + 1, size=2))
    if kind == "A":
        return descriptor_a(d, basis, 1, c, u, init, **common), geo
    if kind == "A0":
        return descriptor_a(d, basis, 0, c, u, init, **common), geo
    if kind == "B":
        desc = descriptor_b(d, basis, u, **common).replace(
            art_lo=random_mask(rng, geo, 2 * rate),
            art_hi=random_mask(rng, geo, 2 * rate))
        return desc, geo
    alone = rng.random() < 0.3
    n = int(rng.integers(1, (c + u if alone else c + 2 * u) + 1))
    upper_open = kind == "F" and rng.random() < 0.5
    desc = descriptor_f(d, basis, n, alone, upper_open, init, **common)
    if not alone:
        desc = desc.replace(art_lo=random_mask(rng, geo, 2 * rate))
    return desc, geo


def draw_defects(rng, geo, layers, rate, pattern):
    """Independent defects, or runs of defects along the time axis on a
    share of the plaquettes over independent background noise."""
    if pattern == "uniform":
        return sorted((t, p) for t in range(layers) for p in geo.plaq_p
                      if rng.random() < rate)
    share = rng.uniform(0.2, 1.0)
    bits = set((t, p) for t in range(layers) for p in geo.plaq_p
               if rng.random() < rate / 4)
    for p in geo.plaq_p:
        if rng.random() >= share:
            continue
        first = int(rng.integers(layers))
        last = int(rng.integers(first, layers)) + 1
        bits ^= {(t, p) for t in range(first, last)}
    return sorted(bits)


def window(seed, d_max, index):
    """Window number index of the search at one D_MAX, from its own
    generator so that any window can be drawn again alone."""
    rng = np.random.default_rng([seed, d_max, index])
    sizes = [d for d in range(3, d_max + 1, 2)]
    d = d_max if rng.random() < 0.6 else int(rng.choice(sizes))
    kind = str(rng.choice(KINDS))
    pattern = "columns" if rng.random() < 0.35 else "uniform"
    rate = float(np.exp(rng.uniform(np.log(0.01), np.log(0.3))))
    w_space, w_time = pick_weights(rng)
    pick = rng.random()
    desc, geo = descriptor(rng, kind, d, rate, d_max=d_max, w_space=w_space,
                           w_time=w_time, limit=65535)
    desc = desc.replace(win=int(rng.integers(WIN_ENTRIES)))
    defects = draw_defects(rng, geo, desc.layers, rate, pattern)

    # BUDGET, no limit, or a limit that stops the window on its way
    if pick < 0.55:
        desc = desc.replace(limit=5000)
    elif pick >= 0.8:
        low = (COST_START + COST_LOAD * desc.entries(defects) + COST_FINISH
               + DISPATCH_SLACK)
        full = decode(desc, defects, d_max).steps
        if full > low + 8:
            desc = desc.replace(limit=int(rng.integers(low, full)))
    return desc, defects, dict(kind=kind, pattern=pattern, rate=rate,
                               limit=desc.limit)


def measure(job):
    seed, d_max, index = job
    desc, defects, how = window(seed, d_max, index)
    result = decode(desc, defects, d_max)
    return {"d_max": d_max, "index": index, "depth": result.deepest_find,
            "fusions": result.most_fusions, "steps": result.steps,
            "overflow": result.overflow, "defects": len(defects),
            "links": sum(result.find_links), "finds": len(result.find_links),
            **how}


# =============================================================================
# Selection and case files
# =============================================================================

def select(rows, count):
    """Alternately the deepest find (ties broken by fusions per pass) and
    the most fusions per pass (ties by depth), without repeats."""
    by_depth = sorted(rows, key=lambda r: (-r["depth"], -r["fusions"],
                                           r["index"]))
    by_fusions = sorted(rows, key=lambda r: (-r["fusions"], -r["depth"],
                                             r["index"]))
    chosen, seen = [], set()
    lists = [iter(by_depth), iter(by_fusions)]
    turn = 0
    while len(chosen) < min(count, len(rows)):
        row = next(lists[turn % 2])
        turn += 1
        if row["index"] in seen:
            continue
        seen.add(row["index"])
        chosen.append(row)
    return chosen


def case_file(folder, seed, row):
    desc, defects, how = window(seed, row["d_max"], row["index"])
    name = f"engine_search_{row['d_max']}_{row['index']}"
    case = {
        "name": name,
        "found_by": (f"make engine-search, D_MAX {row['d_max']}, seed {seed}, "
                     f"window {row['index']} ({how['pattern']} defects at "
                     f"rate {how['rate']:.4f}, limit {how['limit']}, "
                     f"deepest find {row['depth']} links, "
                     f"{row['fusions']} fusions in one pass)"),
        "d_max": row["d_max"],
        "descriptor": dict(vars(desc)),
        "defects": [list(x) for x in defects],
        "gap": 0.0,
    }
    path = folder / f"{name}.json"
    path.write_text("{\n" + ",\n".join(
        f" {json.dumps(key)}: {json.dumps(value)}"
        for key, value in case.items()) + "\n}\n")
    return path


# =============================================================================
# Engine bench
# =============================================================================

def bench_run(job):
    """Every case of one D_MAX on its engine build, in as many simulations
    as assertions stop. Returns the report lines, stopped windows with the
    assertion message."""
    d_max, paths, folder = job
    import test_engine
    report = folder / f"bench_d{d_max}.jsonl"
    log = folder / f"bench_d{d_max}.log"
    report.unlink(missing_ok=True)
    log.unlink(missing_ok=True)
    lines, stopped = [], []
    todo = list(paths)
    while todo:
        listing = folder / f"list_d{d_max}.txt"
        listing.write_text("\n".join(todo) + "\n")
        current = report.with_suffix(".current")
        current.unlink(missing_ok=True)
        seen_log = log.stat().st_size if log.exists() else 0
        with open(log, "a") as out:
            saved = os.dup(1), os.dup(2)
            os.dup2(out.fileno(), 1)
            os.dup2(out.fileno(), 2)
            try:
                test_engine.run_build(
                    d_max, 1, testcase="test_case_batch", seed=1,
                    dump_name="search_failures.jsonl",
                    extra={"SBQ_CASE_LIST": str(listing),
                           "SBQ_CASE_REPORT": str(report),
                           "PYTHONPATH": str(HERE)})
                crashed = False
            except AssertionError:
                crashed = True
            finally:
                os.dup2(saved[0], 1)
                os.dup2(saved[1], 2)
        lines = [json.loads(x) for x in report.read_text().splitlines()] \
            if report.exists() else []
        done = {line["case"] for line in lines}
        todo = [p for p in todo if p not in done]
        if not crashed and not todo:
            break
        with open(log) as handle:
            handle.seek(seen_log)
            messages = [x.strip() for x in handle
                        if "Assertion failed" in x]
        if messages and current.exists() and current.read_text() in todo:
            name = current.read_text()
            stopped.append({"case": name, "message": messages[-1]})
            todo.remove(name)
        else:
            # no assertion stopped the run, so the bench itself failed
            stopped.extend({"case": p, "message": "bench failed, see "
                            f"{log.name}"} for p in todo)
            break
    return d_max, lines, stopped


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--windows", type=int, default=10200,
                        help="windows searched in total, shared by D_MAX")
    parser.add_argument("--dmax", default="5,11,17")
    parser.add_argument("--pick", type=int, default=200,
                        help="windows run on the engine bench in total")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--out", default=str(ROOT / "build" / "engine_search"))
    parser.add_argument("--model-only", action="store_true")
    parser.add_argument("--keep", type=int, default=0,
                        help="copy the worst windows to the CI cases")
    parser.add_argument("--bench-only", action="store_true",
                        help="run the case files of an earlier search again")
    args = parser.parse_args()

    d_set = [int(x) for x in args.dmax.split(",")]
    folder = Path(args.out).resolve()
    cases = folder / "cases"
    workers = max(1, min(2, args.workers))
    if args.bench_only:
        paths = {d_max: sorted(str(p) for p in cases.glob(
            f"engine_search_{d_max}_*.json")) for d_max in d_set}
        return run_bench(d_set, paths, folder, workers, args.keep)
    cases.mkdir(parents=True, exist_ok=True)
    for old in cases.glob("*.json"):
        old.unlink()
    per = -(-args.windows // len(d_set))

    # model search
    jobs = [(args.seed, d_max, n) for d_max in d_set for n in range(per)]
    with Pool(workers) as pool:
        rows = pool.map(measure, jobs, chunksize=16)
    (folder / "model.jsonl").write_text(
        "".join(json.dumps(r) + "\n" for r in rows))
    chosen = {}
    for d_max in d_set:
        mine = [r for r in rows if r["d_max"] == d_max]
        share = args.pick // len(d_set) + (d_max == d_set[-1]) * (
            args.pick % len(d_set))
        chosen[d_max] = select(mine, share)
        print(f"model D_MAX {d_max}: {len(mine)} windows, deepest find "
              f"{max(r['depth'] for r in mine)} links, most fusions in one "
              f"pass {max(r['fusions'] for r in mine)}, overflow "
              f"{sum(r['overflow'] for r in mine)}; picked {len(chosen[d_max])}"
              f" (depth {min(r['depth'] for r in chosen[d_max])} to "
              f"{max(r['depth'] for r in chosen[d_max])})", flush=True)
    paths = {d_max: [str(case_file(cases, args.seed, r)) for r in picked]
             for d_max, picked in chosen.items()}
    if args.model_only:
        return 0
    return run_bench(d_set, paths, folder, workers, args.keep)


def run_bench(d_set, paths, folder, workers, keep=0):
    """Engine bench, one build per D_MAX, and the summary."""
    with Pool(workers) as pool:
        outcomes = pool.map(bench_run, [(d_max, paths[d_max], folder)
                                        for d_max in d_set], chunksize=1)
    status = 0
    for d_max, lines, stopped in outcomes:
        backstops = sum(line["backstop"] for line in lines)
        failing = [line for line in lines if line["problems"]]
        worst = sorted(lines, key=lambda line: line["margin"])
        low = worst[0] if worst else None
        overhead = max((line.get("worst_pass_overhead", 0)
                        for line in lines), default=0)
        print(f"bench D_MAX {d_max}: {len(lines)} windows run, "
              f"{len(stopped)} stopped by an assertion, {backstops} "
              f"backstops, {len(failing)} disagreeing; worst margin "
              + (f"{low['margin']} cycles ({low['cycles']} cycles against "
                 f"{low['steps']} steps, {Path(low['case']).stem})"
                 if low else "none")
              + f"; worst pass overhead {overhead} cycles", flush=True)
        for item in stopped:
            print(f"  stopped {Path(item['case']).stem}: {item['message']}")
        for line in failing:
            print(f"  disagrees {Path(line['case']).stem}: "
                  f"{'; '.join(line['problems'])[:400]}")
        if stopped or failing or backstops or (low and low["margin"] < 0):
            status = 1
    # The absolute margin favours small windows, so the windows closest to
    # their count are ranked by cycles per step.
    every = [line for _, lines, _ in outcomes for line in lines]
    every.sort(key=lambda line: -line["cycles"] / max(line["steps"], 1))
    (folder / "worst.txt").write_text("".join(
        f"{line['cycles'] / max(line['steps'], 1):.3f} {line['cycles']} "
        f"{line['steps']} {line['case']}\n" for line in every))
    print("ten worst by cycles per step: " + ", ".join(
        f"{Path(x['case']).stem} {x['cycles']}/{x['steps']}"
        for x in every[:10]))
    for line in every[:keep]:
        target = HERE / "cases" / Path(line["case"]).name
        target.write_text(Path(line["case"]).read_text())
        print(f"kept {target.name}")
    return status


if __name__ == "__main__":
    sys.exit(main())
