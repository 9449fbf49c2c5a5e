#!/usr/bin/env python3
"""Run the mutants of the enabled units against their tests."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "mutants"))

import run_tests  # noqa: E402
from draw import COLUMNS, read_table  # noqa: E402

MAX_WAIVED = 2
MIN_TIME_LIMIT = 60
TIME_FACTOR = 20
PROOF_TIME_LIMIT = 1800



def read_units(path):
    units = []
    for line in path.read_text().splitlines():
        text = line.split("#")[0].strip()
        if text:
            units.append(text)
    return units


def copy_rtl(target, row=None):
    """Copy rtl/ to target/rtl, apply the row's fault and point the file lists at the copy."""
    if target.exists():
        shutil.rmtree(target)
    copy = target / "rtl"
    shutil.copytree(ROOT / "rtl", copy, ignore=shutil.ignore_patterns("lint"))

    if row is not None:
        path = copy / Path(row["file"]).relative_to("rtl")
        lines = path.read_text().split("\n")
        number = int(row["line"])
        if number > len(lines) or lines[number - 1] != row["old"]:
            return False
        lines[number - 1] = row["new"]
        path.write_text("\n".join(lines))

    prefix = str(copy.relative_to(ROOT))
    for file_list in copy.glob("*.f"):
        text = file_list.read_text()
        text = re.sub(r"(?m)^\+incdir\+rtl\b", f"+incdir+{prefix}", text)
        text = re.sub(r"(?m)^(\s*(?:-v\s+)?)rtl/", rf"\g<1>{prefix}/", text)
        file_list.write_text(text)
    return True


def simulate(test, target, time_limit):
    """Run test on the copy under target. Returns (verdict, reason, seconds)."""
    work = target / "sim"
    work.mkdir(parents=True, exist_ok=True)
    checkers = sorted((ROOT / "dv" / "checkers").glob("*.sv"))
    entries = [f"-f {(target / 'rtl' / f'bsr_{test.build}.f').relative_to(ROOT)}",
               "-f dv/models/models.f"]
    entries += [str(path.relative_to(ROOT)) for path in checkers]
    entries.append(f"-f {test.file_list}")
    file_list = target / "files.f"
    file_list.write_text("\n".join(entries) + "\n")

    # keep the test's own output files inside the mutant's folder
    own = f"build/tests/{test.name}/"
    plusargs = [arg.replace(own, f"{work.relative_to(ROOT)}/") for arg in test.plusargs]

    command = [str(ROOT / "tools" / "sim.sh"), str(file_list.relative_to(ROOT)), test.top, test.seed,
               str(work.relative_to(ROOT))]
    command += [f"--random-init={module}" for module in test.random_modules]
    command += plusargs

    start = time.monotonic()
    with open(target / "run.log", "w") as output:
        # a mutant's design is built once, so keep it out of the compile cache
        environment = dict(os.environ, SIM_CACHE_DIR="")
        process = subprocess.Popen(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True, env=environment)
        try:
            status = process.wait(timeout=time_limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "time-out", f"no result after {time_limit:.0f} s", time.monotonic() - start
    elapsed = time.monotonic() - start

    # the simulator wrapper writes its verdict beside the log
    verdict_path = work / "sim.verdict"
    verdict, _, detail = (verdict_path.read_text(errors="replace").strip().partition("\t")
                          if verdict_path.exists() else ("", "", ""))
    if status == 0 and verdict == "passed":
        return "passed", "", elapsed
    if verdict == "build-error":
        return "no build", detail, elapsed
    if verdict == "check-failed":
        return "killed", detail, elapsed
    wrapper = (target / "run.log").read_text(errors="replace").strip().splitlines()
    return "error", wrapper[-1] if wrapper else f"sim.sh exited with {status}", elapsed


def rtl_section(rtl, build, top):
    files = []
    for line in (rtl / f"bsr_{build}.f").read_text().splitlines():
        text = line.strip()
        if text.startswith("+define+"):
            files.insert(0, "-D" + text[len("+define+"):])
        elif text and not text.startswith(("+", "-", "//")):
            files.append(str(ROOT / text))
    models = [str(ROOT / line.split()[-1])
              for line in (ROOT / "dv" / "models" / "models.f").read_text().splitlines() if line.strip()]
    return (f"read_verilog -sv -I {rtl} {' '.join(files)}\n"
            f"read_verilog -lib {' '.join(models)}\n"
            f"prep -top {top}\n")


def prove(row, target, jobs, build):
    """Prove the mutated module equal to the original with eqy."""
    if not copy_rtl(target, row):
        return "line gone", f"{row['file']}:{row['line']} no longer reads as in the table", 0.0
    match = re.search(r"(?m)^\s*module\s+(\w+)", (ROOT / row["file"]).read_text())
    if not match:
        return "error", f"no module in {row['file']}", 0.0
    top = match.group(1)
    config = target / "equiv.eqy"
    config.write_text("[gold]\n" + rtl_section(ROOT / "rtl", build, top) + "\n[gate]\n"
                      + rtl_section(target / "rtl", build, top)
                      + "\n[strategy sby]\nuse sby\ndepth 10\nengine smtbmc bitwuzla\n")
    command = ["eqy", "-f", str(config), "-d", str(target / "eqy"), "-j", str(jobs)]
    start = time.monotonic()
    with open(target / "eqy.log", "w") as output:
        process = subprocess.Popen(command, cwd=target, stdout=output, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            status = process.wait(timeout=PROOF_TIME_LIMIT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "unproved", f"no proof after {PROOF_TIME_LIMIT} s", time.monotonic() - start
    elapsed = time.monotonic() - start
    if status == 0 and (target / "eqy" / "PASS").exists():
        return "equivalent", "", elapsed
    return "unproved", f"eqy exited with {status}, see {target / 'eqy.log'}", elapsed


def update_table(path, results):
    lines = path.read_text().split("\n")
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if line.startswith("#") or len(fields) != len(COLUMNS) or fields[0] not in results:
            continue
        if fields[9] in ("equivalent", "waived"):
            continue
        verdict = results[fields[0]]
        if verdict in ("killed", "survived"):
            fields[9] = verdict
            lines[index] = "\t".join(fields)
    path.write_text("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--units", default=str(ROOT / "dv" / "mutants" / "units.list"),
                        help="file naming the enabled units, or a comma-separated list")
    parser.add_argument("--ids", default="", help="comma-separated row ids to run")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "mutants" / "run"))
    parser.add_argument("--update", action="store_true", help="write killed and survived into the table")
    args = parser.parse_args()

    table = Path(args.table)
    if not table.is_file():
        print(f"mutants: table {table} not found")
        return 1
    rows = read_table(table)
    units = read_units(Path(args.units)) if Path(args.units).is_file() else args.units.split(",")
    enabled = [row for row in rows if row["unit"] in units]
    if args.ids:
        enabled = [row for row in enabled if row["id"] in args.ids.split(",")]

    tests, errors = run_tests.read_list(ROOT / "dv" / "tests.list")
    for error in errors:
        print(error)
    tests = {test.name: test for test in tests}

    # check the table before running anything
    problems = list(errors)
    waived = [row for row in rows if row["status"] == "waived"]
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} rows waived, at most {MAX_WAIVED} allowed")
    for row in rows:
        if row["status"] in ("equivalent", "waived", "survived") and not row["note"].strip():
            problems.append(f"{row['id']} is {row['status']} without a note")
        if row["status"] not in ("not run", "killed", "survived", "equivalent", "waived"):
            problems.append(f"{row['id']} has unknown status {row['status']}")
    for row in enabled:
        if row["test"] not in tests:
            problems.append(f"{row['id']} names test {row['test']}, which is not in dv/tests.list")
    for problem in problems:
        print(f"mutants: {problem}", flush=True)
    if problems:
        print(f"0 passed, {len(problems)} failed")
        return 1
    if not enabled:
        print(f"mutants: no row of {table} belongs to an enabled unit ({', '.join(units)})")
        print("0 passed, 1 failed")
        return 1

    build_root = Path(args.build_dir)
    if not build_root.is_absolute():
        build_root = ROOT / build_root
    build_root.mkdir(parents=True, exist_ok=True)
    to_run = [row for row in enabled if row["status"] not in ("equivalent", "waived")]
    print(f"mutants: {len(enabled)} rows of units {', '.join(units)}, {len(to_run)} to run on "
          f"{args.jobs} jobs", flush=True)

    # run each test on an unchanged copy first
    limits = {}
    baseline_failed = 0
    names = sorted({row["test"] for row in to_run})
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {}
        for name in names:
            target = build_root / "baseline" / name
            copy_rtl(target)
            futures[pool.submit(simulate, tests[name], target, tests[name].timeout)] = name
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            verdict, reason, elapsed = future.result()
            if verdict == "passed":
                limits[name] = min(tests[name].timeout, max(MIN_TIME_LIMIT, TIME_FACTOR * elapsed))
                print(f"mutants: baseline {name} passes in {elapsed:.1f} s, limit {limits[name]:.0f} s",
                      flush=True)
            else:
                print(f"mutants: baseline {name} fails, {reason}", flush=True)
                baseline_failed += 1
    if baseline_failed:
        print(f"mutants: {baseline_failed} tests fail without a fault, no mutant was run")
        print(f"0 passed, {baseline_failed} failed")
        return 1

    # run the mutants
    results = {}
    counts = {}
    started = time.monotonic()

    def run_row(row):
        target = build_root / row["id"]
        if not copy_rtl(target, row):
            return "line gone", f"{row['file']}:{row['line']} no longer reads as in the table", 0.0
        verdict, reason, elapsed = simulate(tests[row["test"]], target, limits[row["test"]])
        return ("survived" if verdict == "passed" else verdict), reason, elapsed

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_row, row): row for row in to_run}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                verdict, reason, elapsed = future.result()
            except Exception as error:
                verdict, reason, elapsed = "error", f"runner error: {error}", 0.0
            results[row["id"]] = verdict
            # A row recorded as survived is a known weakness listed in the
            # known-issues document; it is reported but does not fail the run.
            if verdict == "survived" and row["status"] == "survived":
                verdict = "known survivor"
            counts[verdict] = counts.get(verdict, 0) + 1
            detail = f": {reason}" if reason else ""
            print(f"mutants: {row['id']} {verdict} ({elapsed:.1f} s) {row['file']}:{row['line']} "
                  f"{row['operator']} by {row['test']}{detail}", flush=True)

    # prove the rows marked equivalent, one at a time on every job
    for row in enabled:
        if row["status"] == "equivalent":
            test = tests[row["test"]]
            verdict, reason, elapsed = prove(row, build_root / row["id"], args.jobs, test.build)
            detail = f": {reason}" if reason else ""
            print(f"mutants: {row['id']} {verdict} ({elapsed:.1f} s) {row['file']}:{row['line']} "
                  f"{row['operator']} by proof{detail}", flush=True)
            counts[verdict] = counts.get(verdict, 0) + 1
        elif row["status"] == "waived":
            print(f"mutants: {row['id']} waived, not run: {row['note']}", flush=True)
            counts["waived"] = counts.get("waived", 0) + 1

    if args.update:
        update_table(table, results)

    passed = sum(counts.get(verdict, 0) for verdict in ("killed", "equivalent", "waived"))
    known = counts.get("known survivor", 0)
    failed = len(enabled) - passed - known
    order = ("killed", "equivalent", "waived", "known survivor", "survived", "unproved", "time-out",
             "no build", "line gone", "error")
    print("mutants: " + ", ".join(f"{counts.get(verdict, 0)} {verdict}" for verdict in order)
          + f" in {time.monotonic() - started:.0f} s")
    if counts.get("no build") or counts.get("line gone"):
        print("mutants: take rows that do not build or whose line is gone out of the table, "
              "then draw their replacements")
    if known:
        print(f"mutants: {known} known survivors, each listed with its reason in the known issues")
        print(f"{passed} passed, {failed} failed, {known} known survivors")
    else:
        print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
