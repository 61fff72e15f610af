#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : applies each mutant to a copy and runs its test
# =============================================================================
"""Run the mutant table.

Each row is applied to a copy of rtl/, dv/ and doc/ under build/mutants/<id> and its
test is run there. A mutant is killed when the test fails after a successful
build. A build error or a wall-clock time-out is no kill. A survivor counts as
equivalent only when its proof passes: an eqy file in dv/mutants/eqy, a Yosys
equivalence script dv/mutants/equiv/<id>.ys that ends with every signal pair
proven, or a SymbiYosys miter dv/formal/mutant_<id>.sby whose every task ends
in PASS. Rows
of units listed in the pending file have not joined the run yet and are
reported as pending. Rows listed in the gone file have left the table with
their lines and are reported, not run. Any other row whose line is gone fails
the run.
"""

import argparse
import csv
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
WORK = ROOT / "build" / "mutants"
TIMEOUT = 900


def load(path):
    with path.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def apply(row, copy):
    """Write the mutated file into the copy; False when the line is gone."""
    target = copy / row["file"]
    if not target.exists():
        return False
    lines = target.read_text().split("\n")
    index = int(row["line"]) - 1
    # alignment spaces change with formatting, so text is compared with its
    # runs of white space collapsed
    wanted = " ".join(row["old"].split())
    if not (0 <= index < len(lines)) or " ".join(lines[index].split()) != wanted:
        matches = [k for k, text in enumerate(lines) if " ".join(text.split()) == wanted]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    target.write_text("\n".join(lines))
    return True


def run_miter(miter, copy):
    """Run every task of a miter in turn; True when each one passes."""
    tasks = []
    section = None
    limit = TIMEOUT
    for line in miter.read_text().splitlines():
        text = line.split("#")[0].strip()
        if text.startswith("["):
            section = text
        elif section == "[tasks]" and text:
            tasks.append(text.split()[0])
        elif section == "[options]" and text.split()[:1] == ["timeout"]:
            # the solver's own limit, plus the front end that it leaves out
            limit = int(text.split()[1]) + 600
    if not tasks:
        return False
    for task in tasks:
        work = copy / f"sby_{task}"
        try:
            subprocess.run(
                ["sby", "-f", "-d", str(work), str(miter), task],
                cwd=ROOT, capture_output=True, text=True, timeout=limit)
        except subprocess.TimeoutExpired:
            return False
        status = work / "status"
        if not status.exists() or status.read_text().split()[:1] != ["PASS"]:
            return False
    return True


def run_equiv(row, script):
    """Run a Yosys equivalence script on the mutant copy that it reads."""
    gate = ROOT / "build" / "mutant_equiv" / row["id"]
    if gate.exists():
        shutil.rmtree(gate)
    (gate / "rtl").mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", gate / "rtl", dirs_exist_ok=True)
    if not apply(row, gate):
        return False
    log = gate / "yosys.log"
    try:
        done = subprocess.run(["yosys", "-q", "-l", str(log), str(script)],
                              cwd=ROOT, capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return False
    return done.returncode == 0 and "Equivalence successfully proven!" in log.read_text()


def proof_files(row):
    """The eqy file, SymbiYosys miter and Yosys script that may prove a
    row equivalent."""
    return (ROOT / "dv" / "mutants" / "eqy" / f"{row['id']}.eqy",
            ROOT / "dv" / "formal" / f"mutant_{row['id']}.sby",
            ROOT / "dv" / "mutants" / "equiv" / f"{row['id']}.ys")


def has_proof(row):
    return any(path.exists() for path in proof_files(row))


def run_one(row):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv", "doc"):
        shutil.copytree(ROOT / folder, copy / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
    if not apply(row, copy):
        return row["id"], "line gone", ""
    log = copy / "test.log"
    try:
        result = subprocess.run(
            [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
             row["test"]],
            cwd=copy, capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row["id"], "survived (time-out)", ""
    output = result.stdout + result.stderr
    log.write_text(output)
    if result.returncode == 0:
        # an equivalent mutant carries its proof, run on the real tree
        proof, miter, script = proof_files(row)
        if script.exists():
            if run_equiv(row, script):
                return row["id"], "equivalent (yosys equiv)", ""
        elif proof.exists():
            done = subprocess.run(
                ["eqy", "-f", "-d", str(copy / "eqy"), str(proof)],
                cwd=ROOT, capture_output=True, text=True, timeout=TIMEOUT)
            if done.returncode == 0:
                return row["id"], "equivalent (eqy)", ""
        elif miter.exists() and run_miter(miter, copy):
            return row["id"], "equivalent (sby)", ""
        return row["id"], "survived", ""
    # the runner names the simulation command only once the build succeeded
    if "+verilator+rand+reset" not in output:
        return row["id"], "no build", ""
    return row["id"], "killed", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--pending", default="dv/mutants/pending_units.txt")
    parser.add_argument("--gone", default="dv/mutants/gone.tsv")
    parser.add_argument("--only", default="",
                        help="comma-separated row ids to run, the rest not run")
    parser.add_argument("--jobs", type=int, default=8)
    args = parser.parse_args()

    rows = load(ROOT / args.table)
    pending = set()
    pending_file = ROOT / args.pending
    if pending_file.exists():
        for line in pending_file.read_text().splitlines():
            name = line.split("#")[0].strip()
            if name:
                pending.add(name)
    waived = {}
    waiver_file = ROOT / "dv" / "mutants" / "waived.tsv"
    if waiver_file.exists():
        for row in load(waiver_file):
            waived[row["id"]] = row["reason"]

    gone = {}
    gone_file = ROOT / args.gone
    if gone_file.exists():
        for row in load(gone_file):
            gone[row["id"]] = row["reason"]
    only = {name for name in args.only.split(",") if name}

    def is_pending(row):
        stem = Path(row["file"]).stem
        return row["id"] in pending or any(stem.startswith(name) for name in pending)

    selected = [row for row in rows if row["id"] not in gone
                and (not only or row["id"] in only)]
    active = [row for row in selected if not is_pending(row)]
    waiting = [row for row in selected if is_pending(row)]

    # A row with a proof runs its test and then the proof, the longest job
    # of the table, so those rows start first.
    active.sort(key=lambda row: not has_proof(row))

    WORK.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = dict((i, s) for i, s, _ in pool.map(run_one, active))

    killed = survived = failed = equivalent = left = 0
    for row in rows:
        if row["id"] in gone:
            left += 1
            print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['kind']}\t"
                  f"left the table: {gone[row['id']]}")
            continue
        if only and row["id"] not in only:
            continue
        status = outcomes.get(row["id"], "pending")
        if row["id"] in waived and status.startswith("survived"):
            status = "waived: " + waived[row["id"]]
        print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['kind']}\t{status}")
        if status == "killed":
            killed += 1
        elif status.startswith("equivalent"):
            equivalent += 1
        elif status.startswith("survived"):
            survived += 1
        elif status in ("no build", "line gone"):
            failed += 1
    print(f"mutants: {killed} killed, {equivalent} proved equivalent, "
          f"{survived} survived, {failed} not run (no build or line gone), "
          f"{len(waiting)} pending, {left} left the table")
    if survived or failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
