#!/usr/bin/env python3
"""Synthesize units as their own tops and summarize timing, cells and RAMs."""

import argparse
import gzip
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

TOOLS_DIR = os.path.dirname(os.path.abspath(__file__))
MACRO_PREFIXES = ("fakeram7_", "fakeregfile_")
LATCH_CELLS = re.compile(r"^(DHLx|DLLx)")
FLOP_LIMIT_BITS = 4096


class ReportError(Exception):
    pass


def synthesize(filelist, top, build_dir, threads):
    environment = dict(os.environ, SYNTH_THREADS=str(threads))
    print(f"units: start {top}", flush=True)
    result = subprocess.run(
        [os.path.join(TOOLS_DIR, "synth.sh"), filelist, top, build_dir],
        env=environment, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(build_dir, "run.log"), "w") as log:
        log.write(result.stdout)
    if result.returncode == 0:
        print(f"units: done {top}", flush=True)
    else:
        errors = [line for line in result.stdout.splitlines() if line.startswith("ERROR")]
        print(f"units: FAIL {top} (exit {result.returncode}): "
              f"{errors[0] if errors else 'see ' + os.path.join(build_dir, 'synth.log')}", flush=True)
    return result.returncode


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    with open(path) as handle:
        return handle.read()


def library_cells(build_dir):
    cells = set()
    for path in read(os.path.join(build_dir, "libs.txt")).split():
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            cells.update(re.findall(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", handle.read(), re.M))
    return cells


def rtl_name(pin):
    """Turn a register pin of the netlist into the RTL signal it came from."""
    name = pin.rsplit("/", 1)[0]
    name = re.sub(r"\$_[A-Za-z0-9_]+$", "", name)
    return name


def rtl_group(name):
    """Drop bit and array indexes so that the bits of one signal group together."""
    return re.sub(r"\[\d+\]", "", name)


def parse_estimate(text):
    """Read the latest paths of the layout estimate, with their logic depth."""
    paths = []
    module = None
    for block in re.split(r"\n(?=Path from |Module )", text):
        heading = re.match(r"Module (\S+):", block)
        if heading:
            module = heading.group(1)
            continue
        if not block.startswith("Path from "):
            continue
        head = re.match(r"Path from (\S+) to (\S+): starts at [\d.]+, arrives at [\d.]+, "
                        r"is needed at [\d.]+, slack (-?[\d.]+)\n", block)
        if not head:
            raise ReportError(f"path not understood: {block[:120]!r}")
        rows = re.findall(r"^\s+[\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+(\S+) \((.*)\)$", block, re.M)
        if not rows:
            raise ReportError(f"path without cells: {block[:120]!r}")
        # Leave out the launching flop or port driver and the buffers that layout adds
        logic = [row for row in rows[1:] if row[1] != "left to layout"]
        paths.append({
            "module": module,
            "start": head.group(1),
            "end": head.group(2),
            "slack": float(head.group(3)),
            "depth": len(logic),
        })
    if not paths:
        raise ReportError("no path in the estimate")
    paths.sort(key=lambda path: path["slack"])
    return paths


def summarize(top, build_dir):
    log = read(os.path.join(build_dir, "synth.log"))
    reports = os.path.join(build_dir, "reports")
    summary = {"top": top}

    flow = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                     r"the clock of (\d+) ps is (met with|missed by) (-?\d+) ps", log)
    if not flow:
        raise ReportError(f"{top}: no cell and slack summary in the log")
    summary["cells"] = int(flow.group(1))
    summary["registers"] = int(flow.group(2))
    summary["area"] = float(flow.group(3))
    spare = int(flow.group(6))
    summary["estimated_slack"] = spare if flow.group(5) == "met with" else -spare
    summary["relaxed"] = "[FLOW-042]" in log
    headroom = re.search(r"\[FLOW-041\] .* a build for speed would have some (\d+) ps to spare", log)
    summary["headroom"] = int(headroom.group(1)) if headroom else None

    results = read(os.path.join(reports, "results.rpt"))
    worst = re.search(r"^worst slack (\S+)$", results, re.M)
    if not worst:
        raise ReportError(f"{top}: no worst slack in results.rpt")
    summary["ideal_slack"] = float(worst.group(1))

    paths = parse_estimate(read(os.path.join(reports, "estimate.rpt")))
    summary["paths"] = paths
    latest = re.search(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+);", log)
    if not latest:
        raise ReportError(f"{top}: the log names no latest path")
    named = [path for path in paths
             if path["module"] == top and (path["start"], path["end"]) == latest.groups()]
    if not named:
        raise ReportError(f"{top}: the latest path of the log is not in the estimate")
    summary["worst"] = named[0]

    usage = {}
    for line in read(os.path.join(reports, "cells.rpt")).splitlines():
        match = re.match(r"^\s+(\d+)\s+[\d.]+\s+(\S+)$", line)
        if match and match.group(2) != "cells":
            usage[match.group(2)] = usage.get(match.group(2), 0) + int(match.group(1))
    if not usage:
        raise ReportError(f"{top}: no cells in cells.rpt")
    known = library_cells(build_dir)
    summary["macros"] = {cell: count for cell, count in usage.items() if cell.startswith(MACRO_PREFIXES)}
    summary["latches"] = {cell: count for cell, count in usage.items() if LATCH_CELLS.match(cell)}
    summary["unmapped"] = {cell: count for cell, count in usage.items() if cell not in known}

    # Group the macro instances of the netlist by the RAM that holds them
    rams = {}
    netlist = read(os.path.join(build_dir, f"{top}.v"))
    for cell, instance in re.findall(r"^\s*((?:%s)\w+) \\?(\S+)\s+\(" % "|".join(MACRO_PREFIXES),
                                     netlist, re.M):
        owner = re.sub(r"\.g_macro\.u_macro\.g_row\[\d+\]\.g_column\[\d+\]\.u_tile\..*$", "", instance)
        rams[(owner, cell)] = rams.get((owner, cell), 0) + 1
    if sum(rams.values()) != sum(summary["macros"].values()):
        raise ReportError(f"{top}: macro instances of the netlist do not match the cell report")
    summary["rams"] = rams

    memories = read(os.path.join(reports, "memories.rpt"))
    summary["flop_memories"] = []
    for line in memories.splitlines():
        if not line or line.startswith("#"):
            continue
        match = re.match(r"^\S+ (\S+): (\d+) x (\d+) = (\d+) bits, ", line)
        if not match:
            raise ReportError(f"{top}: memory line not understood: {line!r}")
        summary["flop_memories"].append((match.group(1), int(match.group(2)), int(match.group(3)),
                                         int(match.group(4))))
    summary["warnings"] = sorted(set(re.findall(r"^Warning: \[([A-Z]+-\d+)\]", log, re.M)))
    return summary


def format_macros(macros):
    if not macros:
        return "none"
    return ", ".join(f"{count} x {cell}" for cell, count in sorted(macros.items()))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("filelist")
    parser.add_argument("build_dir")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--summary-only", action="store_true",
                        help="read the reports of an earlier run")
    parser.add_argument("--worst", type=int, default=10, help="length of the worst-path list")
    arguments = parser.parse_args()

    failed = []
    if not arguments.summary_only:
        with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
            codes = list(pool.map(
                lambda unit: synthesize(arguments.filelist, unit,
                                        os.path.join(arguments.build_dir, unit), arguments.threads),
                arguments.units))
        failed = [unit for unit, code in zip(arguments.units, codes) if code != 0]

    # Summarize every unit, and count a missing or unreadable report as a failure
    summaries = []
    for unit in arguments.units:
        if unit in failed:
            continue
        try:
            summaries.append(summarize(unit, os.path.join(arguments.build_dir, unit)))
        except (ReportError, OSError) as error:
            print(f"units: FAIL {unit}: {error}", flush=True)
            failed.append(unit)

    print()
    print("unit | cells | registers | area um2 | macros | slack ps | speed headroom ps | depth | "
          "worst path | latches | unmapped | clock relaxed | unbuffered slack ps | warnings")
    for summary in summaries:
        worst = summary["worst"]
        headroom = summary["headroom"]
        print(" | ".join(str(field) for field in (
            summary["top"], summary["cells"], summary["registers"], f"{summary['area']:.1f}",
            format_macros(summary["macros"]), summary["estimated_slack"],
            "-" if headroom is None else headroom, worst["depth"],
            f"{rtl_name(worst['start'])} -> {rtl_name(worst['end'])}",
            format_macros(summary["latches"]), format_macros(summary["unmapped"]),
            "yes" if summary["relaxed"] else "no", f"{summary['ideal_slack']:.1f}",
            " ".join(summary["warnings"]) or "-")))

    print()
    print("RAM macros by instance")
    for summary in summaries:
        for (owner, cell), count in sorted(summary["rams"].items()):
            print(f"  {summary['top']}: {owner} {count} x {cell}")

    print()
    print(f"flop arrays over {FLOP_LIMIT_BITS} bits")
    for summary in summaries:
        for name, depth, width, bits in summary["flop_memories"]:
            if bits > FLOP_LIMIT_BITS:
                print(f"  {summary['top']}: {name} {depth} x {width} = {bits} bits")

    # Rank the worst paths over all units, one per pair of RTL signals
    ranked = []
    for summary in summaries:
        seen = set()
        for path in summary["paths"]:
            pair = (rtl_group(rtl_name(path["start"])), rtl_group(rtl_name(path["end"])))
            pair_in_module = (path["module"],) + pair
            if pair_in_module in seen:
                continue
            seen.add(pair_in_module)
            ranked.append((path["slack"], path["module"], pair, path["depth"]))
    ranked.sort(key=lambda entry: entry[0])
    print()
    print(f"worst {arguments.worst} paths, one per pair of signals")
    for slack, top, (start, end), depth in ranked[:arguments.worst]:
        print(f"  {slack:9.1f} ps  depth {depth:3d}  {top}: {start} -> {end}")

    bad = [summary["top"] for summary in summaries
           if summary["latches"] or summary["unmapped"]]
    if failed or bad:
        print(f"units: FAIL {' '.join(failed + bad)}")
        return 1
    print(f"units: PASS {len(summaries)} units")
    return 0


if __name__ == "__main__":
    sys.exit(main())
