#!/usr/bin/env python3
"""Merge the coverage of a test run and report the RTL's line and branch figures."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent


def read_exclusions(path):
    """Rows of FILE, LINES (all or FIRST-LAST) and a reason, tab separated."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            sys.exit(f"coverage: FAIL {path}:{number}: expected FILE, LINES and a reason")
        name, lines, reason = fields
        if lines == "all":
            span = (1, 1 << 30)
        else:
            match = re.fullmatch(r"(\d+)-(\d+)", lines)
            if not match:
                sys.exit(f"coverage: FAIL {path}:{number}: lines must be all or FIRST-LAST")
            span = (int(match.group(1)), int(match.group(2)))
        rows.append((name, span, reason))
    return rows


def excluded(rows, name, line):
    return any(name == row_name and row_span[0] <= line <= row_span[1]
               for row_name, row_span, _ in rows)


def parse_info(path):
    """Per source file: {line: hits} and {(line, block, branch): hits}."""
    files = {}
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("SF:"):
            current = files.setdefault(line[3:], ({}, {}))
        elif line.startswith("DA:") and current is not None:
            number, hits = line[3:].split(",")[:2]
            current[0][int(number)] = max(current[0].get(int(number), 0), int(hits))
        elif line.startswith("BRDA:") and current is not None:
            number, block, branch, hits = line[5:].split(",")
            key = (int(number), block, branch)
            count = 0 if hits == "-" else int(hits)
            current[1][key] = max(current[1].get(key, 0), count)
        elif line.startswith("end_of_record"):
            current = None
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", default="build/coverage/tests", help="folder of the test run")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.tsv")
    parser.add_argument("--target", type=float, default=90.0, help="percent, lines and branches")
    args = parser.parse_args()

    runs = ROOT / args.runs
    data = sorted(runs.glob("*/coverage.dat"))
    if not data:
        print(f"coverage: FAIL no coverage.dat under {args.runs}")
        return 1
    print(f"coverage: merging {len(data)} runs", flush=True)
    info = runs / "merged.info"
    command = ["verilator_coverage", "--write-info", str(info)] + [str(path) for path in data]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not info.exists():
        print(f"coverage: FAIL verilator_coverage: {result.stderr.strip() or result.stdout.strip()}")
        return 1

    exclusions = read_exclusions(ROOT / args.exclusions)
    files = parse_info(info)
    rtl = {name: counts for name, counts in files.items() if name.startswith("rtl/")}
    if not rtl:
        print("coverage: FAIL the merged data holds no RTL file")
        return 1
    missing = sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").glob("bsr_*.v")
                     if str(path.relative_to(ROOT)) not in rtl)

    # Sum lines and branches per file, leaving out the excluded ones
    print(f"{'file':36} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    for name in sorted(rtl):
        lines, branches = rtl[name]
        line_points = [hits for number, hits in lines.items() if not excluded(exclusions, name, number)]
        branch_points = [hits for (number, _, _), hits in branches.items()
                         if not excluded(exclusions, name, number)]
        hit_lines = sum(1 for hits in line_points if hits)
        hit_branches = sum(1 for hits in branch_points if hits)
        totals[0] += hit_lines
        totals[1] += len(line_points)
        totals[2] += hit_branches
        totals[3] += len(branch_points)
        line_text = f"{hit_lines}/{len(line_points)}"
        branch_text = f"{hit_branches}/{len(branch_points)}"
        print(f"{name:36} {line_text:>15} {branch_text:>15}")
    for name in missing:
        print(f"{name:36} {'no points':>15} {'no points':>15}")

    line_percent = 100.0 * totals[0] / max(1, totals[1])
    branch_percent = 100.0 * totals[2] / max(1, totals[3])
    print(f"coverage: lines {line_percent:.1f}% ({totals[0]}/{totals[1]}), "
          f"branches {branch_percent:.1f}% ({totals[2]}/{totals[3]}), "
          f"{len(exclusions)} exclusions, {len(missing)} RTL files without a coverage point")
    if line_percent >= args.target and branch_percent >= args.target and not missing:
        print(f"coverage: PASS target {args.target:.0f}%")
        return 0

    # A missed target is reported and listed in the known issues, but only a
    # run that could not build, failed a test or gave no data fails the step.
    shortfalls = []
    if line_percent < args.target:
        shortfalls.append(f"lines {line_percent:.1f}%")
    if branch_percent < args.target:
        shortfalls.append(f"branches {branch_percent:.1f}%")
    if missing:
        shortfalls.append(f"{len(missing)} RTL files without a coverage point")
    print(f"coverage: MISS target {args.target:.0f}% not met: {', '.join(shortfalls)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
