#!/usr/bin/env python3
# =============================================================================
# check_coverage.py : merges coverage data and checks the figures
# =============================================================================
"""Merge the Verilator coverage files of a coverage run and check them.

Line and branch figures count the RTL sources only. A line is a source line
named by a line or branch point, hit when any point naming it was hit in any
build. A branch is one arm of an if or a conditional operator, merged over
instances and builds. Cover points are the covergroup bins of the cover
modules. Exclusions are listed with their reasons in exclusions.tsv.
"""

import argparse
import csv
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LIMIT = 90.0


def fail(message):
    print(f"coverage: FAIL: {message}")
    sys.exit(1)


def merge(data_dir, merged):
    files = sorted(data_dir.glob("*.dat"))
    if not files:
        fail(f"no coverage data in {data_dir}")
    merged.parent.mkdir(parents=True, exist_ok=True)
    done = subprocess.run(["verilator_coverage", "--write", str(merged)] +
                          [str(f) for f in files], capture_output=True, text=True)
    if done.returncode != 0 or not merged.is_file():
        fail("verilator_coverage could not merge: " + done.stderr.strip())
    return len(files)


def parse(merged):
    """Points of the merged file as (fields, count)."""
    points = []
    lines = merged.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        fail(f"{merged} has no coverage header")
    for number, text in enumerate(lines[1:], start=2):
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            fail(f"{merged}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            key, sep, value = item.partition("\x02")
            if not sep:
                fail(f"{merged}:{number}: unparsed field {item!r}")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def source_lines(spec):
    out = set()
    for part in spec.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        out.update(range(int(first), int(last or first) + 1))
    return out


def rtl_name(path):
    resolved = Path(path)
    if not resolved.is_absolute():
        resolved = ROOT / resolved
    try:
        relative = resolved.resolve().relative_to(ROOT)
    except ValueError:
        return None
    if relative.parts[0] != "rtl" or relative.suffix not in (".sv", ".svh"):
        return None
    return str(relative)


def load_exclusions(path):
    rows = []
    with path.open() as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            if not row.get("reason", "").strip():
                fail(f"exclusion without a reason: {row}")
            if row["kind"] not in ("line", "branch", "function", "cover"):
                fail(f"unknown exclusion kind: {row}")
            rows.append(row)
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", default="build/cov/data")
    parser.add_argument("--merged", default="build/cov/merged.dat")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.tsv")
    parser.add_argument("--covers", default="dv/tb/sbq_*_cover.sv")
    parser.add_argument("--report", default="build/cov/summary.txt")
    parser.add_argument("--bins", action="store_true",
                        help="list every covergroup bin with its count")
    args = parser.parse_args()

    runs = merge(ROOT / args.data, ROOT / args.merged)
    points = parse(ROOT / args.merged)
    exclusions = load_exclusions(ROOT / args.exclusions)

    # The bins are listed ahead of every check, so that a run of a few tests,
    # which fails the line figures, still shows them.
    if args.bins:
        counts = defaultdict(int)
        for fields, count in points:
            if fields.get("t") == "covergroup":
                counts[fields["h"]] += count
        print("Cover points:")
        for name, count in sorted(counts.items()):
            print(f"  {count:>9}  {name}")

    # ---- lines and branches of the RTL
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t")
        if kind not in ("line", "branch"):
            continue
        name = rtl_name(fields.get("f", ""))
        if name is None:
            continue
        for number in source_lines(fields.get("S", "")):
            line_hits[(name, number)] = max(line_hits[(name, number)], count)
        if kind == "branch":
            key = (name, int(fields["l"]), int(fields["n"]), fields.get("o", ""))
            branch_hits[key] += count

    texts = {}

    def text_of(name, number):
        if name not in texts:
            texts[name] = (ROOT / name).read_text().split("\n")
        lines = texts[name]
        return lines[number - 1].strip() if 0 < number <= len(lines) else ""

    sources = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").glob("*.sv"))
    seen = {name for name, _ in line_hits}
    unused = [row for row in exclusions if row["kind"] in ("line", "branch")]
    for name in sources:
        if name not in seen and not any(r["file"] == name and r["match"] == "*"
                                        for r in unused):
            fail(f"{name} has no coverage points")

    # a function exclusion covers every line from its header to endfunction
    spans = []
    for row in exclusions:
        if row["kind"] != "function":
            continue
        text_of(row["file"], 1)
        lines = texts[row["file"]]
        pattern = re.compile(r"^\s*function\b.*\b" + re.escape(row["match"]) + r"\s*\(")
        for index, text in enumerate(lines):
            if pattern.search(text):
                end = index
                while end < len(lines) and not lines[end].strip().startswith("endfunction"):
                    end += 1
                spans.append((row, row["file"], index + 1, end + 1))
                break
        else:
            fail(f"function exclusion matches nothing: {row['file']} {row['match']}")

    def excluded(kind, name, number, arm=""):
        for row, file_name, first, last in spans:
            if file_name == name and first <= number <= last:
                row["used"] = True
                return True
        text = text_of(name, number)
        for row in exclusions:
            if row["kind"] != kind or row["file"] != name:
                continue
            if row["match"] == "*" or row["match"] == text:
                if kind == "branch" and row.get("arm") and row["arm"] != arm:
                    continue
                row["used"] = True
                return True
        return False

    per_file = defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    missed_lines = []
    for (name, number), count in sorted(line_hits.items()):
        entry = per_file[name]
        if excluded("line", name, number):
            entry[2] += 1
            continue
        entry[0] += 1
        if count:
            entry[1] += 1
        else:
            missed_lines.append(f"{name}:{number}: {text_of(name, number)}")
    missed_branches = []
    for (name, number, column, arm), count in sorted(branch_hits.items()):
        entry = per_file[name]
        if excluded("branch", name, number, arm):
            entry[5] += 1
            continue
        entry[3] += 1
        if count:
            entry[4] += 1
        else:
            missed_branches.append(f"{name}:{number}:{column} {arm}: {text_of(name, number)}")

    # ---- cover points
    groups = set()
    for path in sorted(ROOT.glob(args.covers)):
        groups.update(re.findall(r"^\s*covergroup\s+(\w+)", path.read_text(), re.M))
    if not groups:
        fail(f"no covergroup in {args.covers}")
    bins = defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "covergroup":
            bins[fields["h"]] += count
    for group in sorted(groups):
        if not any(h.startswith(group + ".") for h in bins):
            fail(f"covergroup {group} has no data")
    cover_rows = {row["match"]: row for row in exclusions if row["kind"] == "cover"}
    unhit = []
    waived = []
    for name, count in sorted(bins.items()):
        if count:
            continue
        if name in cover_rows:
            cover_rows[name]["used"] = True
            waived.append(f"{name}: {cover_rows[name]['reason']}")
        else:
            unhit.append(name)

    stale = [row for row in exclusions if not row.get("used")]

    # ---- report
    total = [sum(v[k] for v in per_file.values()) for k in range(6)]
    line_pct = 100.0 * total[1] / total[0] if total[0] else 0.0
    branch_pct = 100.0 * total[4] / total[3] if total[3] else 0.0
    cover_hit = sum(1 for c in bins.values() if c)

    out = [f"{'File':<32} {'Lines':>13} {'Excl':>5} {'Branches':>13} {'Excl':>5}"]
    for name in sorted(per_file):
        v = per_file[name]
        out.append(f"{name:<32} {v[1]:>6}/{v[0]:<6} {v[2]:>5} {v[4]:>6}/{v[3]:<6} {v[5]:>5}")
    out.append("")
    out.append(f"runs merged     {runs}")
    out.append(f"lines           {total[1]}/{total[0]} = {line_pct:.1f} % "
               f"({total[2]} excluded)")
    out.append(f"branches        {total[4]}/{total[3]} = {branch_pct:.1f} % "
               f"({total[5]} excluded)")
    out.append(f"cover points    {cover_hit}/{len(bins)} hit, {len(waived)} unhit "
               f"with a listed reason")
    out.append("")
    out.append("Missed lines:")
    out.extend("  " + m for m in missed_lines)
    out.append("Missed branches:")
    out.extend("  " + m for m in missed_branches)
    out.append("Cover points without a hit:")
    out.extend("  " + m for m in unhit)
    out.append("Cover points without a hit, listed:")
    out.extend("  " + m for m in waived)
    out.append("Exclusions that match nothing:")
    out.extend(f"  {r['kind']} {r['file']} {r['match']}" for r in stale)
    report = "\n".join(out) + "\n"
    (ROOT / args.report).write_text(report)
    print(report)

    problems = []
    if line_pct < LIMIT:
        problems.append(f"lines {line_pct:.1f} % below {LIMIT} %")
    if branch_pct < LIMIT:
        problems.append(f"branches {branch_pct:.1f} % below {LIMIT} %")
    if unhit:
        problems.append(f"{len(unhit)} cover points without a hit")
    if stale:
        problems.append(f"{len(stale)} exclusions match nothing")
    if problems:
        fail(", ".join(problems))
    print("coverage: PASS")


if __name__ == "__main__":
    main()
