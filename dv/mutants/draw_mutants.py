#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draws mutant lines and faults into the table
# =============================================================================
"""Draw one-line RTL faults.

Candidate lines of the listed units are split into control and data lines;
each group is shuffled once with GNU shuf on a fixed random source and the
first lines whose text admits an operator of the fixed list are taken. New
draws only append rows: lines already in the table are skipped.
"""

import argparse
import csv
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("&&", "||"),
    ("||", "&&"),
    ("+ 1", "- 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|count|ptr|busy|idle|done|last|full|empty|"
    r"head|tail|free|hold|start|abort|fire|pending|used)\w*", re.IGNORECASE)

SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|module|endmodule|"
                  r"input|output|logic|function|endfunction|return|assert|a_\w+|else \$|"
                  r"\$error|end|begin|default|always|assign\s+\w+\s*=\s*'0)")


def mutate(text):
    """First operator of the list that applies, kept off the assignment."""
    # split off a nonblocking or continuous assignment target
    match = re.match(r"^(.*?\b(?:assign\s+)?[\w.\[\]:'+ -]+?\s*(?:<=|=)(?!=))(.*)$", text)
    head, body = ("", text)
    if match and not re.match(r"^\s*(if|else if)\b", text):
        head, body = match.group(1), match.group(2)
    elif re.match(r"^\s*(if|else if)\s*\(", text):
        # condition first, then the statement behind it
        depth = 0
        for index, char in enumerate(text):
            if char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
                if depth == 0:
                    head, body = "", text[:index + 1]
                    tail = text[index + 1:]
                    for old, new in OPERATORS:
                        if old in body:
                            return body.replace(old, new, 1) + tail
                    return None
    for old, new in OPERATORS:
        if old in body:
            return head + body.replace(old, new, 1)
    return None


def candidates(path):
    """Lines of a file that may carry a fault, with their mutated text."""
    rows = []
    in_assert = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if "`ifndef SYNTHESIS" in stripped:
            in_assert = True
        if in_assert:
            if "`endif" in stripped:
                in_assert = False
            continue
        if not stripped or SKIP.match(stripped) or "rst_ni" in stripped \
                or stripped.startswith("for ") or stripped.startswith("for("):
            continue
        new = mutate(text)
        if new is not None and new != text:
            rows.append((number, text, new))
    return rows


def shuffled(items, seed):
    """Order items with shuf on a fixed random source."""
    source = ROOT / "build" / "mutants" / f"random_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((f"sbq-mutants-{seed}\n" * 4096).encode())
    keys = "\n".join(str(k) for k in range(len(items))) + "\n"
    out = subprocess.run(["shuf", f"--random-source={source}"], input=keys,
                         capture_output=True, text=True, check=True).stdout.split()
    return [items[int(k)] for k in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--units", required=True,
                        help="unit=test pairs, e.g. sbq_ingest=dv/tests/test_ingest.py")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--exact", action="store_true",
                        help="a unit is one file, rtl/<unit>.sv, not a prefix")
    args = parser.parse_args()

    table = ROOT / args.table
    existing = []
    if table.exists():
        with table.open() as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in existing}

    units = dict(pair.split("=", 1) for pair in args.units.split(","))
    control, data = [], []
    for unit, test in units.items():
        pattern = f"{unit}.sv" if args.exact else f"{unit}*.sv"
        for path in sorted((ROOT / "rtl").glob(pattern)):
            rel = str(path.relative_to(ROOT))
            for number, old, new in candidates(path):
                if (rel, str(number)) in taken:
                    continue
                entry = (rel, number, old, new, test)
                (control if CONTROL_WORDS.search(old) else data).append(entry)

    half = args.count // 2
    picked = [("control", e) for e in shuffled(control, args.seed)[:args.count - half]]
    picked += [("data", e) for e in shuffled(data, args.seed)[:half]]

    fields = ["id", "file", "line", "kind", "old", "new", "test"]
    # ids of rows that left the table are not given again
    start = max((int(row["id"][1:]) for row in existing), default=0)
    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        for row in existing:
            writer.writerow(row)
        for index, (kind, (rel, number, old, new, test)) in enumerate(picked, start=start + 1):
            writer.writerow({"id": f"M{index:02d}", "file": rel, "line": number, "kind": kind,
                             "old": old.strip(), "new": new.strip(), "test": test})


if __name__ == "__main__":
    main()
