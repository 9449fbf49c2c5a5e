#!/usr/bin/env python3
"""Layout figures per unit"""

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
STEPS = ("synth", "layout", "equiv")


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    with open(path) as handle:
        return handle.read()


def read_record(unit_dir):
    """Read the steps, status and run times that the layout script wrote."""
    record = {"steps": {}}
    for line in read(os.path.join(unit_dir, "run.txt")).splitlines():
        words = line.split()
        if len(words) == 3 and words[0] in STEPS:
            record["steps"][words[0]] = (int(words[1]), int(words[2]))
        elif len(words) >= 2 and words[0] in ("unit", "build", "size", "parameters"):
            record[words[0]] = " ".join(words[1:])
        else:
            raise ReportError(f"{unit_dir}/run.txt: line not understood: {line!r}")
    for key in ("unit", "build", "size"):
        if key not in record:
            raise ReportError(f"{unit_dir}/run.txt has no {key}")
    return record


def read_figures(path):
    figures = {}
    for line in read(path).splitlines():
        words = line.split()
        if len(words) == 4 and words[0] == "slack":
            figures[(words[1], words[2])] = float(words[3])
        elif len(words) == 2:
            figures[words[0]] = float(words[1])
        else:
            raise ReportError(f"{path}: line not understood: {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures:
                raise ReportError(f"{path} has no {check} slack at {corner}")
    for key in ("area", "macros", "cells", "wire_length", "signal_nets", "open_nets"):
        if key not in figures:
            raise ReportError(f"{path} has no {key}")
    return figures


def count_drc(path):
    """Count the violations that the router left."""
    text = read(path)
    count = len(re.findall(r"^\s*violation type:", text, re.M))
    if text.strip() and count == 0:
        raise ReportError(f"{path} is not empty but lists no violation")
    return count


def router_drc_count(path):
    """Read the violation count that the router logged."""
    try:
        metrics = json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}")
    if "detailedroute__route__drc_errors" not in metrics:
        raise ReportError(f"{path} has no violation count")
    return int(metrics["detailedroute__route__drc_errors"])


def equivalence_verdict(unit_dir):
    text = read(os.path.join(unit_dir, "equiv.log"))
    verdict = re.search(r"^equiv: (PASS|FAIL)\b.*$", text, re.M)
    if not verdict:
        raise ReportError(f"{unit_dir}/equiv.log has no verdict")
    return verdict.group(1)


def summarize(unit_dir):
    record = read_record(unit_dir)
    summary = dict(record)
    steps = record["steps"]
    if "synth" not in steps:
        raise ReportError(f"{unit_dir}: synthesis did not finish")
    if steps["synth"][0] != 0:
        summary["state"] = "synthesis failed"
        return summary
    if "layout" not in steps:
        raise ReportError(f"{unit_dir}: layout did not finish")
    nickname = f"bsr_{record['build']}_{record['unit'].removeprefix('bsr_')}"
    if record["size"] != "full":
        nickname += f"_{record['size']}"
    reports = os.path.join(unit_dir, "flow", "reports", "asap7", nickname, "base")
    logs = os.path.join(unit_dir, "flow", "logs", "asap7", nickname, "base")
    if steps["layout"][0] != 0:
        stages = sorted(name[:-4] for name in os.listdir(logs) if name.endswith(".log")) \
            if os.path.isdir(logs) else []
        summary["state"] = f"layout failed in {stages[-1] if stages else 'setup'}"
        drc_report = os.path.join(reports, "5_route_drc.rpt")
        if os.path.isfile(os.path.join(logs, "5_2_route.json")):
            summary["drc"] = count_drc(drc_report)
            summary["state"] += f" after routing with {summary['drc']} DRC violations"
        return summary
    summary["figures"] = read_figures(os.path.join(reports, "6_figures.rpt"))
    summary["drc"] = count_drc(os.path.join(reports, "5_route_drc.rpt"))
    logged = router_drc_count(os.path.join(logs, "5_2_route.json"))
    if logged != summary["drc"]:
        raise ReportError(f"{unit_dir}: the router logged {logged} violations and its report "
                          f"lists {summary['drc']}")
    if "equiv" not in steps:
        raise ReportError(f"{unit_dir}: equivalence check did not finish")
    summary["equiv"] = equivalence_verdict(unit_dir)
    if (summary["equiv"] == "PASS") != (steps["equiv"][0] == 0):
        raise ReportError(f"{unit_dir}: equivalence verdict and exit status disagree")
    figures = summary["figures"]
    misses = []
    if figures["open_nets"] > 0:
        misses.append(f"{int(figures['open_nets'])} open nets")
    if summary["drc"] > 0:
        misses.append(f"{summary['drc']} DRC")
    for corner in CORNERS:
        for check in CHECKS:
            if figures[(corner, check)] < 0:
                misses.append(f"{check} at {corner}")
    if summary["equiv"] != "PASS":
        misses.append("not proved equal")
    summary["state"] = "met" if not misses else "missed: " + ", ".join(misses)
    return summary


def uncovered_units(top_path, list_path):
    """Name the units of the top that the layout list leaves out."""
    instanced = set(re.findall(r"^\s*(bsr_\w+)\s+(?:#\s*\(|u_\w+\s*\()", read(top_path), re.M))
    listed = set()
    for line in read(list_path).splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            listed.add(words[0])
    return sorted(instanced - listed)


def format_minutes(steps, step):
    if step not in steps:
        return "-"
    return f"{steps[step][1] / 60:.1f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build_dir", help="folder that holds one folder per unit")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--cover", metavar="TOP.v",
                        help="fail if a unit that this top instantiates is not in --list")
    parser.add_argument("--list", default="syn/pnr_units.txt")
    arguments = parser.parse_args()

    summaries = []
    failed = []
    if arguments.cover:
        missing = uncovered_units(arguments.cover, arguments.list)
        if missing:
            print(f"pnr report: FAIL {arguments.list} leaves out {' '.join(missing)}", flush=True)
            failed += missing
    for unit in arguments.units:
        try:
            summaries.append(summarize(os.path.join(arguments.build_dir, unit)))
        except (ReportError, OSError, ValueError) as error:
            print(f"pnr report: FAIL {unit}: {error}", flush=True)
            failed.append(unit)

    # Print one line per unit
    heading = ["unit", "size", "routed", "DRC"]
    heading += [f"{check} {corner} ps" for corner in CORNERS for check in CHECKS]
    heading += ["area um2", "wire um", "cells", "macros", "equivalence",
                "synth min", "layout min", "equiv min", "state"]
    print(" | ".join(heading))
    for summary in summaries:
        steps = summary["steps"]
        row = [summary["unit"], summary["size"]]
        if "figures" in summary:
            figures = summary["figures"]
            row += ["yes" if figures["open_nets"] == 0 else f"no ({int(figures['open_nets'])} open)",
                    str(summary["drc"])]
            row += [f"{figures[(corner, check)]:.1f}" for corner in CORNERS for check in CHECKS]
            row += [f"{figures['area']:.0f}", f"{figures['wire_length']:.0f}",
                    f"{int(figures['cells'])}", f"{int(figures['macros'])}", summary["equiv"]]
        else:
            row += ["no", str(summary.get("drc", "-"))] + ["-"] * 4 + ["-"] * 4 + ["-"]
        row += [format_minutes(steps, step) for step in STEPS]
        row.append(summary["state"])
        print(" | ".join(row))
    for summary in summaries:
        if summary.get("parameters", "-") != "-":
            print(f"{summary['unit']} {summary['size']}: {summary['parameters']}")

    missed = [summary["unit"] for summary in summaries if summary["state"] != "met"]
    if failed or missed:
        print(f"pnr report: FAIL {' '.join(failed + missed)}")
        return 1
    print(f"pnr report: PASS {len(summaries)} units")
    return 0


if __name__ == "__main__":
    sys.exit(main())
