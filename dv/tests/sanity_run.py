# =============================================================================
# sanity_run.py : logical failure rates at d = 5 and d = 7
# =============================================================================

import argparse
import json
import os
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sbq_runner  # noqa: E402
from sbq_env import (  # noqa: E402
    Bench, Tag, base_seed, generate, run_experiments, scaled_cfg)
from model.constants import GRAPH_CIRCUIT, KIND_A, ceil64  # noqa: E402
from model.experiment import epoch_windows, residual_syndrome  # noqa: E402
from model.record import (  # noqa: E402
    FLAG_MISMATCH, FLAG_NOT_DECODED, FLAG_OVERFLOW)

NOISE = 0.01
DISTANCES = (5, 7)
D_MAX = 7
ENGINES = 4
BUILD = "sanity_d7"
SUMMARY = "sanity_summary.json"
CIRCUIT_SUMMARY = "sanity_circuit_summary.json"
CIRCUIT_TEST = "test_sanity_circuit"
CIRCUIT_BANK = 0

# A trial is one experiment of TRIAL commit periods (2d syndrome rounds
# each, C = U = d) closed by the data-qubit readout, initialized and read
# out in one basis (X and Z in turn). It fails when the readout-basis logical
# of the generated errors, corrected by every data mask committed in that
# basis, is flipped.


def received_sections(ec, beats, d_max):
    """(basis, flags, data mask) of every section of a received record, or
    None when the record is too short."""
    d = ec.run.xcfg.d
    dq = ceil64(d * d)
    sb = ceil64((d * d - 1) // 2)
    out = []
    pos = 2
    for win in epoch_windows(ec, d_max):
        end = pos + 1 + dq + (2 * sb if win.kind == KIND_A else 0)
        if end > len(beats):
            return None
        header = beats[pos]
        mask = 0
        for n in range(dq):
            mask |= beats[pos + 1 + n] << (64 * n)
        out.append(((header >> 2) & 1, (header >> 33) & 0x3F, mask))
        pos = end
    return out


class Tally:
    def __init__(self, d, trial):
        self.d = d
        self.trial = trial
        self.trials = 0
        self.failures = 0
        self.model_failures = 0
        self.overflow = 0
        self.not_decoded = 0
        self.mismatch = 0
        self.odd = 0
        self.broken = 0
        self.cycles = 0
        self.seconds = 0.0
        self.failed_seeds = []

    def summary(self):
        periods = self.trials * self.trial
        rate = self.failures / self.trials if self.trials else None
        per_period = None
        if rate is not None and rate < 1:
            per_period = 1 - (1 - rate) ** (1 / self.trial)
        return {
            "d": self.d, "trials": self.trials, "periods": periods,
            "rounds": periods * 2 * self.d, "failures": self.failures,
            "rate_per_trial": rate, "rate_per_period": per_period,
            "model_failures": self.model_failures,
            "overflow_sections": self.overflow,
            "not_decoded_sections": self.not_decoded,
            "mismatch_sections": self.mismatch,
            "odd_residual_trials": self.odd, "broken_trials": self.broken,
            "cycles": self.cycles, "seconds": round(self.seconds, 1),
            "failed_seeds": self.failed_seeds,
        }


@cocotb.test()
async def test_sanity(dut):
    """Trials at 1 % noise, every record equal to the model."""
    periods, trial, trials, seed = run_size()
    first, count = trial_range(trials)
    bench = await Bench.create(dut, seed, "test_sanity")
    bench.log.info("sanity: trials %d to %d of %d commit periods per "
                   "distance, noise %.3f, seed %d", first, first + count - 1,
                   trial, NOISE, seed)

    def items(d):
        out = []
        for n in range(first, first + count):
            basis = n & 1
            xcfg = scaled_cfg(d, init_basis=basis, readout_basis=basis)
            exp = generate(d, trial * 2 * d, NOISE,
                           seed=seed + 1000 * d + n, init_basis=basis,
                           readout_basis=basis)
            out.append((xcfg, exp))
        return out

    await experiments(bench, items, trial, count,
                      {"noise": NOISE, "trial_periods": trial,
                       "seed": seed, "first_trial": first}, SUMMARY)


@cocotb.test()
async def test_sanity_circuit(dut):
    """Trials in circuit mode, every edge faulted at 0.4 %, every record
    equal to the model."""
    from test_top_circuit import (
        SANITY_RATE, CircuitBench, circuit_cfg, circuit_experiment,
        class_slab, load_slabs)
    from test_top_weights import access
    periods, trial, trials, seed = run_size()
    first, count = trial_range(trials)
    bench = await CircuitBench.create(dut, seed, "test_sanity_circuit")
    bench.apb.max_gap = 1
    bench.log.info("circuit sanity: trials %d to %d of %d commit periods per "
                   "distance, rate %.4f per edge, seed %d", first,
                   first + count - 1, trial, SANITY_RATE, seed)

    # weight 2 in every field of bank 0, both bases, before any experiment
    await load_slabs(bench, CIRCUIT_BANK, (class_slab(),) * 2)
    await access(bench, "GRAPH", True, GRAPH_CIRCUIT)
    await access(bench, "WEIGHT_BANK", True, CIRCUIT_BANK)

    def items(d):
        out = []
        for n in range(first, first + count):
            basis = n & 1
            xcfg = circuit_cfg(d, CIRCUIT_BANK, init_basis=basis,
                               readout_basis=basis)
            cexp = circuit_experiment(d, trial * 2 * d, SANITY_RATE,
                                      seed + 1000 * d + n, basis)
            out.append((xcfg, cexp.exp))
        return out

    await experiments(bench, items, trial, count,
                      {"rate_per_edge": SANITY_RATE, "weight": 2,
                       "trial_periods": trial, "seed": seed,
                       "first_trial": first}, CIRCUIT_SUMMARY)


def run_size():
    """(periods, trial periods, trials, bench seed) of a run."""
    periods = int(os.environ.get("SBQ_SANITY_PERIODS", "400"))
    trial = int(os.environ.get("SBQ_SANITY_TRIAL", "4"))
    trials = -(-periods // trial)
    return periods, trial, trials, base_seed(1) * 1000 + 100


def trial_range(trials):
    """(first trial, trial count) of this simulation, all of them unless a
    worker of a split run is given its share."""
    first = int(os.environ.get("SBQ_SANITY_FIRST", "0"))
    count = int(os.environ.get("SBQ_SANITY_COUNT", str(trials - first)))
    return first, count


async def experiments(bench, items, trial, trials, head, summary):
    """Runs items(d) for every distance, scores the records as received
    and fails unless every record equals the model. The rates of the
    distances are compared on the merged summary of every worker."""
    bench.sb.allow_not_decoded = True

    # records as received, and model disagreements collected, not fatal
    received = {}
    check = bench.sb.check_record

    def capture(item, obs):
        received.setdefault(item.ec.run.number, []).append(
            (item.ec, list(obs.beats)))
        check(item, obs)

    bench.sb.check_record = capture
    disagreements = []

    def collect(item, obs, pred, problems):
        ec = item.ec
        tag = ec.run.tag
        text = (f"{ec.name} (d {ec.run.xcfg.d}, experiment seed "
                f"{tag.seed if isinstance(tag, Tag) else None}) differs "
                "from the model: " + "; ".join(problems[:6]))
        bench.log.error(text)
        disagreements.append(text)

    bench.mismatch = collect

    tallies = {}
    for d in DISTANCES:
        tally = tallies[d] = Tally(d, trial)
        first_run = len(bench.stream.runs)
        start_cycle = bench.cycle
        start_time = time.time()
        await run_experiments(bench, items(d))
        tally.cycles = bench.cycle - start_cycle
        tally.seconds = time.time() - start_time
        for run in bench.stream.runs[first_run:]:
            score(bench, run, received.get(run.number, []), tally)
        bench.log.info("d = %d: %s", d, tally.summary())

    out = dict(head, distances=[tallies[d].summary() for d in DISTANCES],
               model_disagreements=len(disagreements))
    Path(summary).write_text(json.dumps(out, indent=1) + "\n")
    low, high = tallies[5], tallies[7]
    bench.log.info("logical failures: d = 5 %d of %d trials, d = 7 %d of %d "
                   "trials", low.failures, low.trials, high.failures,
                   high.trials)
    if disagreements:
        bench.fail(f"{len(disagreements)} records differ from the model, "
                   f"first: {disagreements[0]}")
    for tally in (low, high):
        if tally.trials != trials or tally.broken:
            bench.fail(f"d = {tally.d}: {tally.trials} trials scored, "
                       f"{tally.broken} incomplete, expected {trials}")
        if tally.odd:
            bench.fail(f"d = {tally.d}: {tally.odd} trials without overflow "
                       "leave an odd readout-basis plaquette")


def score(bench, run, records, tally):
    """Logical failure of one experiment from the records as received, and
    from the model's records for comparison."""
    exp = run.tag.exp
    tally.trials += 1
    if run.state != "closed" or len(records) != len(run.closes):
        tally.broken += 1
        return
    basis = run.xcfg.readout_basis
    committed = 0
    clean = True
    for ec, beats in records:
        sections = received_sections(ec, beats, bench.d_max)
        if sections is None:
            tally.broken += 1
            return
        for sec_basis, flags, mask in sections:
            tally.overflow += int(bool(flags & FLAG_OVERFLOW))
            tally.not_decoded += int(bool(flags & FLAG_NOT_DECODED))
            tally.mismatch += int(bool(flags & FLAG_MISMATCH))
            if sec_basis == basis:
                committed ^= mask
                clean &= not flags & (FLAG_OVERFLOW | FLAG_NOT_DECODED)
    odd, logical = residual_syndrome(exp, committed)
    tally.failures += logical
    if logical:
        tally.failed_seeds.append(run.tag.seed)
        bench.log.info("d = %d, experiment seed %d: logical failure",
                       tally.d, run.tag.seed)
    tally.odd += int(bool(odd) and clean)

    model = 0
    for ec, rec, _ in bench.sb.checked:
        if ec.run is run:
            for sec in rec.sections:
                if sec.basis == basis:
                    model ^= sec.data_mask
    tally.model_failures += residual_syndrome(exp, model)[1]


# =============================================================================
# Entry without pytest
# =============================================================================

def merge(parts):
    """One summary from the summaries of the workers, in trial order."""
    parts = sorted(parts, key=lambda part: part["first_trial"])
    out = {k: v for k, v in parts[0].items()
           if k not in ("distances", "first_trial", "model_disagreements")}
    out["workers"] = len(parts)
    out["model_disagreements"] = sum(p["model_disagreements"] for p in parts)
    out["distances"] = []
    for index, first in enumerate(parts[0]["distances"]):
        entries = [p["distances"][index] for p in parts]
        merged = {"d": first["d"]}
        for key in first:
            if key in ("d", "rate_per_trial", "rate_per_period"):
                continue
            if key == "failed_seeds":
                merged[key] = [s for e in entries for s in e[key]]
            elif key == "seconds":
                merged[key] = round(sum(e[key] for e in entries), 1)
            else:
                merged[key] = sum(e[key] for e in entries)
        tally = Tally(first["d"], out["trial_periods"])
        tally.trials = merged["trials"]
        tally.failures = merged["failures"]
        rates = tally.summary()
        merged["rate_per_trial"] = rates["rate_per_trial"]
        merged["rate_per_period"] = rates["rate_per_period"]
        out["distances"].append(merged)
    return out


def run_worker(args, name, first, count, folder):
    """Runs one worker's trials in its own folder below the build folder.
    Returns its results file and summary, each None when missing."""
    folder.mkdir(parents=True, exist_ok=True)
    (folder / name).unlink(missing_ok=True)
    (folder / "results.xml").unlink(missing_ok=True)
    try:
        results = sbq_runner.run(
            "sbq_top", sbq_runner.read_filelist("sbq.f"), "sanity_run", BUILD,
            parameters={"DMax": D_MAX, "NumEngines": ENGINES},
            testcase=[CIRCUIT_TEST if args.circuit else "test_sanity"],
            seed=args.seed, test_dir=str(folder),
            results_xml=str(folder / "results.xml"),
            extra_env={"SBQ_DMAX": str(D_MAX), "SBQ_ENGINES": str(ENGINES),
                       "SBQ_SEED": str(args.seed), "SBQ_BUILD": BUILD,
                       "SBQ_SANITY_PERIODS": str(args.periods),
                       "SBQ_SANITY_TRIAL": str(args.trial),
                       "SBQ_SANITY_FIRST": str(first),
                       "SBQ_SANITY_COUNT": str(count)})
    except (SystemExit, RuntimeError) as error:
        print(f"simulation of trials {first} to {first + count - 1} "
              f"stopped: {error}")
        return None, None
    summary = folder / name
    if not summary.exists():
        return results, None
    return results, json.loads(summary.read_text())


def main():
    parser = argparse.ArgumentParser(
        description="Logical failure rates of the RTL at d = 5 and d = 7 "
                    "on the D_MAX 7 build, at 1 % noise or in circuit mode "
                    "at 0.4 % per edge.")
    parser.add_argument("--periods", type=int, default=400,
                        help="commit periods per distance (default 400)")
    parser.add_argument("--trial", type=int, default=4,
                        help="commit periods per experiment (default 4)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--workers", type=int, default=1,
                        help="simulations that share the trials (default 1)")
    parser.add_argument("--circuit", action="store_true",
                        help="circuit-level graph and noise")
    args = parser.parse_args()
    from cocotb_tools.check_results import get_results
    name = CIRCUIT_SUMMARY if args.circuit else SUMMARY
    summary = sbq_runner.BUILD / BUILD / name
    summary.unlink(missing_ok=True)

    # Every trial keeps its own seed and basis whichever worker runs it, so
    # the merged result does not depend on the worker count.
    trials = -(-args.periods // args.trial)
    workers = max(1, min(args.workers, trials))
    bounds = [trials * k // workers for k in range(workers + 1)]
    sbq_runner.compile_bench(
        "sbq_top", sbq_runner.read_filelist("sbq.f"), BUILD,
        parameters={"DMax": D_MAX, "NumEngines": ENGINES})
    runs = sbq_runner.build_dir(BUILD) / "runs"
    mode = "circuit" if args.circuit else "phen"

    def share(k):
        return run_worker(args, name, bounds[k], bounds[k + 1] - bounds[k],
                          runs / f"{mode}_{k}")

    with ThreadPoolExecutor(max_workers=workers) as pool:
        done = list(pool.map(share, range(workers)))

    failed = False
    for k, (results, part) in enumerate(done):
        tests, fails = get_results(results) if results else (0, 0)
        if fails or not tests or part is None:
            print(f"worker {k} (trials {bounds[k]} to {bounds[k + 1] - 1}) "
                  f"failed, see {runs}")
            failed = True
    parts = [part for _, part in done if part is not None]
    if len(parts) != workers:
        print("no summary written" if not parts else
              f"{workers - len(parts)} workers wrote no summary")
        return 1

    merged = merge(parts)
    summary.write_text(json.dumps(merged, indent=1) + "\n")
    for entry in merged["distances"]:
        print("d = {d}: logical failures {failures} of {trials} trials "
              "({periods} commit periods, {rounds} rounds), rate {rate} "
              "per trial, {overflow_sections} overflow sections, "
              "{cycles} cycles, {seconds} s".format(
                  rate=entry["rate_per_trial"], **entry))
        print(f"d = {entry['d']}: failing experiment seeds "
              f"{entry['failed_seeds']}")
    low, high = merged["distances"]
    if merged["model_disagreements"]:
        print(f"{merged['model_disagreements']} records differ from the model")
        failed = True
    if not high["failures"] * low["trials"] < low["failures"] * high["trials"]:
        print(f"logical failure rate at d = 7 ({high['failures']} of "
              f"{high['trials']}) is not lower than at d = 5 "
              f"({low['failures']} of {low['trials']})")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
