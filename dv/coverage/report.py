#!/usr/bin/env python3
"""Merge the coverage of a test run per build and check the RTL's line and branch figures."""

import argparse
import re
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent


def fail(text):
    print(f"coverage: FAIL {text}", flush=True)
    return 1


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
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("SF:"):
            current = files.setdefault(line[3:], ({}, {}))
        elif line.startswith("DA:") and current is not None:
            fields = line[3:].split(",")
            line_number, hits = int(fields[0]), int(fields[1])
            current[0][line_number] = max(current[0].get(line_number, 0), hits)
        elif line.startswith("BRDA:") and current is not None:
            line_number, block, branch, hits = line[5:].split(",")
            key = (int(line_number), block, branch)
            count = 0 if hits == "-" else int(hits)
            current[1][key] = max(current[1].get(key, 0), count)
        elif line.startswith("end_of_record"):
            current = None
        elif re.match(r"^(TN|FN|FNDA|FNF|FNH|LF|LH|BRF|BRH):", line) or not line.strip():
            continue
        else:
            raise ValueError(f"{path}:{number}: unexpected line {line[:60]!r}")
    return files


COVER_LABEL = re.compile(r"^\s*(c(\d+)_\w+)\s*:\s*(?:cover\b|$)", re.MULTILINE)
USER_POINT = re.compile(r"^C '(.*)' (\d+)$")


def cover_labels(path):
    """The cover property labels of the checker source, by test plan point."""
    points = {}
    for match in COVER_LABEL.finditer(path.read_text()):
        points.setdefault(int(match.group(2)), []).append(match.group(1))
    return points


def read_waivers(path, labels):
    """Rows of LABEL, BUILDS (all or a comma list) and a reason, tab separated."""
    known = {name for names in labels.values() for name in names}
    waivers = {}
    if not path.is_file():
        sys.exit(f"coverage: FAIL waiver file {path} not found")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            sys.exit(f"coverage: FAIL {path}:{number}: expected LABEL, BUILDS and a reason")
        label, build_text, reason = (field.strip() for field in fields)
        builds = {"200g", "400g"} if build_text == "all" else set(build_text.split(","))
        if not builds or not builds <= {"200g", "400g"}:
            sys.exit(f"coverage: FAIL {path}:{number}: builds must be all or 200g, 400g")
        if label not in known:
            sys.exit(f"coverage: FAIL {path}:{number}: waived label {label} is not a cover point")
        if label in waivers:
            sys.exit(f"coverage: FAIL {path}:{number}: label {label} waived twice")
        waivers[label] = (builds, reason)
    return waivers


def user_hits(data):
    """Hits of every cover property label over the coverage data files."""
    hits = {}
    for path in data:
        for line in path.read_text(errors="replace").splitlines():
            match = USER_POINT.match(line)
            if not match:
                continue
            fields = dict(field.split("\x02", 1) for field in match.group(1).split("\x01")[1:]
                          if "\x02" in field)
            if fields.get("t") != "user":
                continue
            label = fields.get("o", "")
            hits[label] = hits.get(label, 0) + int(match.group(2))
    return hits


def report_cover_points(build, data, labels, required, waivers):
    """Print every cover point as hit, missed or waived. Returns True when all required ones are met."""
    hits = user_hits(data)
    waived = {label: reason for label, (builds, reason) in waivers.items() if build in builds}
    missed = []
    for point in required:
        names = labels.get(point, [])
        if not names:
            print(f"coverage: {build}: C{point} missed (no cover property)")
            missed.append(f"C{point}")
            continue
        unhit = [name for name in names if not hits.get(name) and name not in waived]
        for name in names:
            if hits.get(name):
                print(f"coverage: {build}: C{point} {name} hit ({hits[name]})")
            elif name in waived:
                print(f"WAIVED {name}: {waived[name]}")
            else:
                print(f"coverage: {build}: C{point} {name} missed (0)")
        if unhit:
            missed.append(f"C{point}")
    hit = len(required) - len(missed)
    print(f"coverage: {build}: cover points {hit} of {len(required)} hit", flush=True)
    if missed:
        print(f"coverage: MISS {build}: cover points missed: {', '.join(missed)}")
        return False
    return True


def rows_by_build(list_path):
    """The build of every row of the test list."""
    builds = {}
    for line in list_path.read_text().splitlines():
        text = line.strip()
        if text and not text.startswith("#"):
            fields = shlex.split(text)
            builds[fields[0]] = fields[1]
    return builds


def rtl_files(build):
    """The RTL files of a build, from its file list."""
    names = []
    for line in (ROOT / "rtl" / f"bsr_{build}.f").read_text().splitlines():
        text = line.strip()
        if text.endswith(".v") and not text.startswith(("+", "-", "#", "//")):
            names.append(text)
    return names


def merge(data, info):
    command = ["verilator_coverage", "--write-info", str(info)] + [str(path) for path in data]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                            stdin=subprocess.DEVNULL)
    if result.returncode != 0 or not info.exists():
        return result.stderr.strip() or result.stdout.strip() or "no output"
    return ""


def report_build(build, runs, names, known, points, exclusions, target, labels, required, waivers):
    """Print one build's figures. Returns True when the target is met."""
    data = [runs / name / "coverage.dat" for name in names
            if (runs / name / "coverage.dat").is_file()]
    absent = [name for name in names if not (runs / name / "coverage.dat").is_file()]
    for name in absent:
        if name in known:
            print(f"coverage: {build}: {name} left no data (known failure under Verilator)")
    absent = [name for name in absent if name not in known]
    if absent:
        fail(f"{build}: {len(absent)} rows left no coverage data: {', '.join(sorted(absent)[:10])}")
        return None
    if not data:
        fail(f"{build}: no coverage data under {runs.relative_to(ROOT)}")
        return None
    print(f"coverage: {build}: merging {len(data)} runs", flush=True)
    info = runs / f"merged_{build}.info"
    error = merge(data, info)
    if error:
        fail(f"{build}: verilator_coverage: {error}")
        return None
    files = parse_info(info)
    sources = rtl_files(build)

    # A file that no run reached takes its points, all unhit, from bsr_top.
    unreached = [name for name in sources if name not in files]
    if unreached:
        if points is None or not points.is_file():
            fail(f"{build}: {len(unreached)} RTL files have no coverage point and no point list "
                 f"was given: {', '.join(unreached)}")
            return None
        zero_info = runs / f"points_{build}.info"
        error = merge([points], zero_info)
        if error:
            fail(f"{build}: verilator_coverage on the point list: {error}")
            return None
        zero = parse_info(zero_info)
        for name in unreached:
            if name in zero:
                files[name] = zero[name]

    # A whole-file exclusion is only for a file without points, so that logic
    # added to it later is counted
    whole = [name for name, span, _ in exclusions if span == (1, 1 << 30)]
    counted = [name for name in whole if name in files and (files[name][0] or files[name][1])]
    for name in counted:
        lines, branches = files[name]
        fail(f"{build}: {name} is excluded as a whole in the exclusions, but it has "
             f"{len(lines)} line and {len(branches)} branch points. Exclude lines by number, "
             f"or remove the row.")
    if counted:
        return None

    # Sum lines and branches per file, leaving out the excluded ones
    print(f"{'file (' + build + ')':40} {'lines':>13} {'branches':>13}")
    totals = [0, 0, 0, 0]
    empty = []
    for name in sources:
        if name not in files:
            if any(row_name == name and row_span == (1, 1 << 30) for row_name, row_span, _ in exclusions):
                print(f"{name:40} {'excluded':>13} {'excluded':>13}")
            else:
                empty.append(name)
                print(f"{name:40} {'0% (none)':>13} {'0% (none)':>13}")
            continue
        lines, branches = files[name]
        line_points = [hits for number, hits in lines.items() if not excluded(exclusions, name, number)]
        branch_points = [hits for (number, _, _), hits in branches.items()
                         if not excluded(exclusions, name, number)]
        hit_lines = sum(1 for hits in line_points if hits)
        hit_branches = sum(1 for hits in branch_points if hits)
        totals[0] += hit_lines
        totals[1] += len(line_points)
        totals[2] += hit_branches
        totals[3] += len(branch_points)
        note = "  (not reached)" if name in unreached else ""
        print(f"{name:40} {f'{hit_lines}/{len(line_points)}':>13} "
              f"{f'{hit_branches}/{len(branch_points)}':>13}{note}")

    line_percent = 100.0 * totals[0] / max(1, totals[1])
    branch_percent = 100.0 * totals[2] / max(1, totals[3])
    line_text = f"{line_percent:.1f}% ({totals[0]:,} of {totals[1]:,})"
    branch_text = f"{branch_percent:.1f}% ({totals[2]:,} of {totals[3]:,})"
    reached = len(sources) - len(unreached)
    print(f"coverage: {build}: lines {line_text}, branches {branch_text}, "
          f"{reached} of {len(sources)} RTL files reached", flush=True)

    points_met = report_cover_points(build, data, labels, required, waivers)

    shortfalls = []
    if line_percent < target:
        shortfalls.append(f"lines {line_percent:.1f}%")
    if branch_percent < target:
        shortfalls.append(f"branches {branch_percent:.1f}%")
    if empty:
        shortfalls.append(f"{len(empty)} RTL files without any point and without an exclusion "
                          f"({', '.join(empty)})")
    if shortfalls:
        print(f"coverage: MISS {build}: target {target:.0f}% not met: {', '.join(shortfalls)}")
        return False
    if not points_met:
        return False
    print(f"coverage: PASS {build}: target {target:.0f}% and every cover point met")
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", default="build/coverage/tests", help="folder of the test run")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--xfail", default="dv/coverage/xfail.tsv",
                        help="rows that fail under Verilator only, which may leave no data")
    parser.add_argument("--build", action="append", choices=("200g", "400g"),
                        help="build to report (repeat for more)")
    parser.add_argument("--points", default="build/coverage/points_BUILD.dat",
                        help="zero-hit points of bsr_top, with BUILD in the name")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.tsv")
    parser.add_argument("--target", type=float, default=90.0, help="percent, lines and branches")
    parser.add_argument("--cover-source", default="dv/checkers/bsr_cover_points.sv",
                        help="checker whose cover property labels cN_... name the test plan points")
    parser.add_argument("--waivers", default="dv/coverage/cover_waivers.tsv",
                        help="cover property labels that need not be hit, with a reason")
    parser.add_argument("--cover-points", type=int, default=12,
                        help="test plan points C1 to this number that must each be hit")
    args = parser.parse_args()

    runs = ROOT / args.runs
    builds = rows_by_build(ROOT / args.list)
    ran = sorted(path.parent.name for path in runs.glob("*/run.log"))
    known = set()
    for line in (ROOT / args.xfail).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            known.add(line.split("\t")[0].strip())
    unknown = [name for name in ran if name not in builds]
    if unknown:
        return fail(f"rows not in {args.list}: {', '.join(unknown)}")
    exclusions = read_exclusions(ROOT / args.exclusions)
    labels = cover_labels(ROOT / args.cover_source)
    required = list(range(1, args.cover_points + 1))
    waivers = read_waivers(ROOT / args.waivers, {point: labels.get(point, []) for point in required})
    print(f"coverage: {len(exclusions)} exclusions in {args.exclusions}, "
          f"{len(waivers)} cover point waivers in {args.waivers}")

    verdicts = []
    for build in args.build or ["200g", "400g"]:
        names = [name for name in ran if builds[name] == build]
        if not names:
            verdicts.append(fail(f"{build}: no row of this build ran") == 0)
            continue
        points = ROOT / args.points.replace("BUILD", build)
        verdict = report_build(build, runs, names, known, points, exclusions, args.target, labels,
                               required, waivers)
        verdicts.append(bool(verdict))
    return 0 if all(verdicts) else 1


if __name__ == "__main__":
    sys.exit(main())
