# =============================================================================
# circuit_sanity.py : model failure rates of circuit-level windows
# =============================================================================

import argparse
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.circuit import uniform_slab  # noqa: E402
from model.experiment import CircuitExperiments, scaled_rates  # noqa: E402

DISTANCES = (5, 7)
D_MAX = 7
WEIGHT = 2

# A trial is one experiment of TRIAL commit periods (2d syndrome rounds
# each, C = U = d) closed by the data-qubit readout, initialized and read out
# in one basis, X and Z in turn. Every edge of that basis's circuit-level
# graph is faulted with the same probability, and the slab holds one weight
# everywhere. The trial fails when the committed data masks leave the
# logical flipped.


def run(d, rate, trials, trial_periods, budget, seed):
    per_basis = [CircuitExperiments(d, D_MAX, basis, trial_periods * 2 * d,
                                    rate, uniform_slab(D_MAX, WEIGHT),
                                    budget=budget,
                                    seed=seed * 1000 + 10 * d + basis)
                 for basis in (0, 1)]
    tally = {"d": d, "trials": trials, "periods": trials * trial_periods,
             "failures": 0, "overflow_trials": 0, "odd_trials": 0,
             "faults": 0}
    start = time.time()
    for n in range(trials):
        trial = per_basis[n & 1].trial()
        tally["failures"] += trial.logical
        tally["overflow_trials"] += int(trial.overflow > 0)
        tally["odd_trials"] += int(bool(trial.odd) and not trial.overflow)
        tally["faults"] += trial.faults
    tally["seconds"] = round(time.time() - start, 1)
    return tally


def main():
    parser = argparse.ArgumentParser(
        description="Logical failures of the model's windowed circuit-level "
                    "decoding at d = 5 and 7.")
    parser.add_argument("--rates", default="0.004",
                        help="per-edge fault rates, comma separated")
    parser.add_argument("--periods", type=int, default=4000,
                        help="commit periods per distance (default 4000)")
    parser.add_argument("--trial", type=int, default=4,
                        help="commit periods per experiment (default 4)")
    parser.add_argument("--budget", default="5000",
                        help="work limit of every window, or 'scaled' for "
                             "the BUDGET of the scaled test rates")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    trials = -(-args.periods // args.trial)
    failed = False
    for rate in (float(text) for text in args.rates.split(",")):
        tallies = []
        for d in DISTANCES:
            budget = (scaled_rates(d)[2] if args.budget == "scaled"
                      else int(args.budget))
            tally = run(d, rate, trials, args.trial, budget, args.seed)
            tallies.append(tally)
            print("rate {rate}: d = {d}, {failures} failures in {trials} "
                  "trials ({periods} commit periods), {overflow_trials} "
                  "trials with overflow, {odd_trials} odd without overflow, "
                  "{faults} faults, {seconds} s".format(rate=rate, **tally),
                  flush=True)
        low, high = tallies
        lower = high["failures"] < low["failures"]
        print(f"rate {rate}: d = 7 lower than d = 5: {lower}")
        failed |= not lower or any(t["odd_trials"] for t in tallies)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
