#!/usr/bin/env python3
"""Run the tests of dv/tests.list in parallel."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILDS = ("200g", "400g")
DEFAULT_TIMEOUT = 600
RUNNERS = {"sim": "tools/sim.sh", "verilate": "tools/verilate.sh"}

# Top-level benches whose test dispatch is cut down for each Verilator build.
# With every test in one build, Verilator inlines all of them into the
# dispatching process and ran out of 12 GB before it wrote the model.
SPLIT_BENCHES = {"tb_top_b2b": "dv/top/tb_top_b2b.sv", "tb_top_peer": "dv/top/tb_top_peer.sv"}
DISPATCH_ITEM = re.compile(r'^\s*"([A-Za-z0-9_]+)"\s*:')


class Test:
    def __init__(self, line_number, fields):
        if len(fields) < 5:
            raise ValueError("expected name, build, file list, top and seed")
        self.line_number = line_number
        self.name, self.build, self.file_list, self.top, self.seed = fields[:5]
        self.plusargs = []
        self.random_modules = []
        self.timeout = DEFAULT_TIMEOUT
        self.xfail = None
        self.xfail_match = None
        self.regress = False
        self.part = 0

        if self.build not in BUILDS:
            raise ValueError(f"build {self.build} is not one of {', '.join(BUILDS)}")
        if not self.seed.isdigit():
            raise ValueError(f"seed {self.seed} is not a number")
        if not re.fullmatch(r"[A-Za-z0-9_.-]+", self.name):
            raise ValueError(f"name {self.name} holds characters other than letters, digits, _ . -")

        for field in fields[5:]:
            if field.startswith("+"):
                self.plusargs.append(field)
            elif field.startswith("random="):
                self.random_modules.append(field[len("random="):])
            elif field.startswith("timeout="):
                self.timeout = float(field[len("timeout="):])
            elif field.startswith("xfail="):
                self.xfail = field[len("xfail="):]
            elif field.startswith("xfail_match="):
                self.xfail_match = compile_match(field[len("xfail_match="):])
            elif field == "regress":
                self.regress = True
            else:
                raise ValueError(f"unknown field {field}")
        check_mark(self.xfail, self.xfail_match)


def compile_match(text):
    """The pattern of a known failure, compiled."""
    if not text:
        raise ValueError("xfail_match is empty")
    try:
        return re.compile(text)
    except re.error as error:
        raise ValueError(f"xfail_match {text!r} is not a regular expression: {error}")


def check_mark(reason, match):
    """A known failure needs both its reason and the pattern of its first error."""
    if reason is not None and not reason.strip():
        raise ValueError("xfail gives no reason")
    if reason is not None and match is None:
        raise ValueError("xfail needs xfail_match, the pattern of the expected first error")
    if match is not None and reason is None:
        raise ValueError("xfail_match without xfail")


def read_list(path):
    tests = []
    errors = []
    names = set()
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        try:
            test = Test(number, shlex.split(text))
        except ValueError as error:
            errors.append(f"{path}:{number}: {error}")
            continue
        if test.name in names:
            errors.append(f"{path}:{number}: test {test.name} is listed twice")
            continue
        names.add(test.name)
        tests.append(test)
    return tests, errors


def read_xfail(path):
    """Rows of NAME, PATTERN and REASON, tab separated, that this run expects to fail."""
    marks = {}
    errors = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            errors.append(f"{path}:{number}: expected a test name, a pattern and a reason")
            continue
        try:
            match = compile_match(fields[1].strip())
        except ValueError as error:
            errors.append(f"{path}:{number}: {error}")
            continue
        marks[fields[0].strip()] = (fields[2].strip(), match)
    return marks, errors


# A bench that does not know the row's test stops as a failed check, but the
# row then tests nothing, so it is a runner error.
UNKNOWN_TEST = re.compile(r": unknown test \S*$")


def first_error(log_text):
    lines = [line for line in log_text.splitlines() if line.strip()]
    for line in lines:
        if re.match(r"^(ERROR|FATAL|%Error|%Fatal)|: error:", line):
            return line.strip()
    for line in reversed(lines):
        if line.startswith("TEST FAILED"):
            return line.strip()
    return lines[-1].strip() if lines else "no output"


def group_of(test):
    """Tests of one group compile the same design and share its compiled copy."""
    defines = tuple(arg for arg in test.plusargs if arg.startswith("+define+"))
    return (test.build, test.file_list, test.top, defines, test.part)


def test_value(test):
    """The test that a row asks its bench to run (+test=NAME)."""
    for arg in test.plusargs:
        if arg.startswith("+test="):
            return arg[len("+test="):]
    return ""


def split_parts(tests, size):
    """Number the parts of each split bench, at most size dispatched tests to a part."""
    values = {}
    for test in tests:
        if test.top in SPLIT_BENCHES:
            key = (test.build, test.file_list, test.top)
            names = values.setdefault(key, [])
            if test_value(test) not in names:
                names.append(test_value(test))
    for test in tests:
        if test.top in SPLIT_BENCHES:
            names = values[(test.build, test.file_list, test.top)]
            test.part = names.index(test_value(test)) // size + 1


def write_split_bench(test, members, build_root):
    """Write the bench with only the dispatch items of its part, and a file list that reads it."""
    source = ROOT / SPLIT_BENCHES[test.top]
    keep = {test_value(member) for member in members}
    lines = source.read_text().splitlines()
    out = []
    inside = False
    found = set()
    for line in lines:
        if re.match(r"^\s*case \(test_name\)", line):
            inside = True
        elif inside and re.match(r"^\s*endcase", line):
            inside = False
        elif inside:
            match = DISPATCH_ITEM.match(line)
            if match and match.group(1) not in keep:
                continue
            if match:
                found.add(match.group(1))
        out.append(line)
    missing = keep - found
    if missing:
        raise ValueError(f"{source.name} dispatches no test named {', '.join(sorted(missing))}")
    folder = build_root / "split" / slug(test.build, test.top, str(test.part))
    folder.mkdir(parents=True, exist_ok=True)
    bench = folder / source.name
    text = "\n".join(out) + "\n"
    if not bench.exists() or bench.read_text() != text:
        bench.write_text(text)
    entries = []
    for line in (ROOT / test.file_list).read_text().splitlines():
        entries.append(str(bench.relative_to(ROOT)) if line.strip() == SPLIT_BENCHES[test.top] else line)
    file_list = folder / "files.f"
    text = "\n".join(entries) + "\n"
    if not file_list.exists() or file_list.read_text() != text:
        file_list.write_text(text)
    return str(file_list.relative_to(ROOT))


def slug(*parts):
    """A file name made of the parts."""
    return re.sub(r"[^A-Za-z0-9]+", "_", "_".join(parts)).strip("_")


def model_dir(build_root, test):
    """The folder of the Verilator model that a group shares."""
    build, file_list, top, defines, part = group_of(test)
    return build_root / "obj" / slug(build, file_list, top, *defines, *([str(part)] if part else []))


def priority(test):
    """Top-level tests and long limits first, so that the longest do not start last."""
    return (not test.name.startswith("top_"), -test.timeout)


def write_file_list(test, build_root, members=None):
    """Write the test's file list at a path shared by its build and bench.

    The simulator reuses a compiled design only for the same file list path,
    so tests of one bench read one list.
    """
    bench_list = test.file_list
    name = slug(test.build, test.file_list)
    if test.part:
        bench_list = write_split_bench(test, members, build_root)
        name = slug(test.build, test.file_list, test.top, str(test.part))
    file_list = build_root / "lists" / f"{name}.f"
    checkers = sorted((ROOT / "dv" / "checkers").glob("*.sv"))
    entries = [f"-f rtl/bsr_{test.build}.f", "-f dv/models/models.f"]
    entries += [str(path.relative_to(ROOT)) for path in checkers]
    entries.append(f"-f {bench_list}")
    text = "\n".join(entries) + "\n"
    file_list.parent.mkdir(parents=True, exist_ok=True)
    if not file_list.exists() or file_list.read_text() != text:
        file_list.write_text(text)
    return file_list


# One build of a top-level bench at a time, because each can take up to its
# memory cap. The scheduler counts the builds it started, so that it gives the
# other jobs other rows meanwhile.
TOP_BUILD = threading.Lock()
TOP_BUILDS_RUNNING = [0]
TOP_BUILD_COUNT = threading.Lock()


def build_split_bench(test, build_root, file_list, environment, memory):
    """Build a split bench's model before its leader runs. Returns a failure reason or ''."""
    work = build_root / test.name
    command = [str(ROOT / RUNNERS["verilate"]), str(file_list.relative_to(ROOT)), test.top,
               test.seed, str(work.relative_to(ROOT))]
    command += [arg for arg in test.plusargs if arg.startswith("+define+")]
    build_environment = dict(environment, VERILATE_BUILD_ONLY="1", VERILATE_MEMORY=str(memory))
    with TOP_BUILD:
        print(f"building {test.top} part {test.part} ({test.build}) for {test.name}", flush=True)
        start = time.monotonic()
        with open(work / "build.log", "w") as output:
            process = subprocess.Popen(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, env=build_environment,
                                       start_new_session=True)
            status, cpu = wait_with_usage(process, float("inf"))
        print(f"built {test.top} part {test.part} ({test.build}) in {time.monotonic() - start:.0f} s, "
              f"{cpu:.0f} s CPU", flush=True)
    if status != 0:
        return first_error((work / "verilator.log").read_text(errors="replace"))
    return ""


def run_test(test, runner, build_root, file_list, leader, memory=0):
    work = build_root / test.name
    work.mkdir(parents=True, exist_ok=True)
    environment = dict(os.environ)
    if runner == "verilate":
        # followers run the model that their group's leader built
        environment["VERILATE_OBJ_DIR"] = str(model_dir(build_root, test))
        environment["VERILATE_REUSE"] = "0" if leader else "1"

    if not (ROOT / test.file_list).is_file():
        return "ERROR", f"file list {test.file_list} not found", 0.0, 0.0

    # Build a split bench on its own first, so that its time limit covers the run only
    if runner == "verilate" and leader and test.part:
        try:
            reason = build_split_bench(test, build_root, file_list, environment, memory)
        finally:
            with TOP_BUILD_COUNT:
                TOP_BUILDS_RUNNING[0] -= 1
        if reason:
            return "ERROR", f"build failed: {reason}", 0.0, 0.0
        environment["VERILATE_REUSE"] = "1"

    command = [str(ROOT / RUNNERS[runner]), str(file_list.relative_to(ROOT)), test.top, test.seed,
               str(work.relative_to(ROOT))]
    command += [f"--random-init={module}" for module in test.random_modules]

    # Move output files that a row names under build/tests into this run's
    # folder, so that a run in another build folder finds its folder and keeps
    # its own files.
    own = f"build/tests/{test.name}/"
    command += [arg.replace(own, f"{work.relative_to(ROOT)}/") for arg in test.plusargs]

    # Remove the verdict and log of an earlier run, so that a run that stops
    # before the simulator starts is not judged by them
    if runner == "sim":
        for name in ("sim.log", "sim.verdict"):
            (work / name).unlink(missing_ok=True)

    start = time.monotonic()
    output_path = work / "run.log"
    with open(output_path, "w") as output:
        process = subprocess.Popen(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True, env=environment)
        status, cpu = wait_with_usage(process, start + test.timeout)
        if status is None:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "ERROR", f"time-out after {test.timeout:.0f} s", time.monotonic() - start, cpu
    elapsed = time.monotonic() - start

    if status == 0:
        return "PASS", "", elapsed, cpu
    log_name = "sim.log" if runner == "sim" else "verilator.log"
    log_path = work / log_name
    log_text = log_path.read_text(errors="replace") if log_path.exists() else ""
    if not log_text:
        return "ERROR", f"no {log_name}: " + first_error(output_path.read_text(errors="replace")), elapsed, cpu
    reason = first_error(log_text)
    if not ran_to_verdict(runner, work, output_path) or UNKNOWN_TEST.search(reason):
        return "ERROR", reason, elapsed, cpu
    return "FAIL", reason, elapsed, cpu


def ran_to_verdict(runner, work, output_path):
    """True when the test ran and failed its own checks, not when it did not build or run."""
    if runner == "sim":
        verdict_path = work / "sim.verdict"
        return verdict_path.exists() and verdict_path.read_text().startswith("check-failed")
    output = output_path.read_text(errors="replace")
    return re.search(r"^verilate: FAIL \S+ seed ", output, re.MULTILINE) is not None


def wait_with_usage(process, deadline):
    """Wait for the process until the deadline. Returns (exit status or None, CPU seconds).

    The CPU time covers the process and every child it waited for, so it does
    not depend on the load of a shared machine the way the wall time does.
    """
    delay = 0.05
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() >= deadline:
            return None, 0.0
        time.sleep(delay)
        delay = min(1.0, delay * 2)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default=str(ROOT / "dv" / "tests.list"))
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--build", choices=BUILDS, action="append",
                        help="run only the rows of this build (repeat for more)")
    parser.add_argument("--ci", action="store_true",
                        help="leave out the rows marked regress, which only make regress runs")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--runner", choices=sorted(RUNNERS), default="sim")
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "tests"))
    parser.add_argument("--xfail", help="file of rows that fail only under this runner, with reasons")
    parser.add_argument("--drop-models", action="store_true",
                        help="delete each group's Verilator model once its rows have run")
    parser.add_argument("--split", type=int, default=8,
                        help="tests of a top-level bench in one Verilator build")
    parser.add_argument("--split-memory", type=int, default=12_000_000_000,
                        help="address space cap of each top-level Verilator build, in bytes")
    parser.add_argument("--one-per-group", action="store_true",
                        help="run the first top-level row of each group (name up to its second _) only")
    args = parser.parse_args()

    tests, errors = read_list(Path(args.list))
    if args.xfail:
        marks, xfail_errors = read_xfail(Path(args.xfail))
        errors += xfail_errors
        names = {test.name for test in tests}
        errors += [f"{args.xfail}: {name} is not in {args.list}" for name in marks if name not in names]
        for test in tests:
            if test.name in marks:
                test.xfail, test.xfail_match = marks[test.name]
    for error in errors:
        print(error)
    if args.filter:
        tests = [test for test in tests if re.search(args.filter, test.name)]
    if args.build:
        tests = [test for test in tests if test.build in args.build]
    if args.ci:
        left_out = sum(1 for test in tests if test.regress)
        tests = [test for test in tests if not test.regress]
        print(f"leaving out {left_out} rows marked regress", flush=True)
    if args.one_per_group:
        seen = set()
        chosen = []
        for test in tests:
            if test.name.startswith("top_"):
                group = (test.build, "_".join(test.name.split("_")[:2]))
                if group in seen:
                    continue
                seen.add(group)
            chosen.append(test)
        print(f"running {len(chosen)} of {len(tests)} rows, one top-level row per group and build",
              flush=True)
        tests = chosen
    if args.runner == "verilate":
        split_parts(tests, max(1, args.split))
    if not tests and not errors:
        print(f"no test matches '{args.filter}'")
        print("0 passed, 1 failed")
        return 1

    build_root = Path(args.build_dir)
    if not build_root.is_absolute():
        build_root = ROOT / build_root
    build_root.mkdir(parents=True, exist_ok=True)
    tests.sort(key=priority)
    print(f"running {len(tests)} tests on {args.jobs} jobs", flush=True)

    # Run one test of each group first, and the rest of the group once it has
    # ended, so that they find the group's design already compiled. The test
    # with the shortest limit leads, because the others wait for its end.
    file_lists = {}
    waiting = {}
    for test in tests:
        waiting.setdefault(group_of(test), []).append(test)
    unfinished = {group: len(members) for group, members in waiting.items()}
    first = []
    for group, members in waiting.items():
        leader = min(members, key=lambda test: test.timeout)
        try:
            file_lists[group] = write_file_list(leader, build_root, list(members))
        except ValueError as error:
            print(f"FAIL {', '.join(test.name for test in members)}: {error}", flush=True)
            errors.append(str(error))
            continue
        members.remove(leader)
        first.append(leader)

    counts = {"passed": 0, "failed": len(errors)}
    known = []

    # A marked row is a known failure only when it fails its own checks with
    # the first error of its mark. A pass, a runner error or any other first
    # error fails the run.
    def report(test, future):
        try:
            verdict, reason, elapsed, cpu = future.result()
        except Exception as error:
            verdict, reason, elapsed, cpu = "ERROR", f"runner error: {error}", 0.0, 0.0
        times = f"({elapsed:.1f} s, {cpu:.1f} s CPU)"
        if verdict == "PASS" and test.xfail:
            print(f"XPASS {test.name} {times}: passed although marked xfail, take the mark off",
                  flush=True)
            counts["failed"] += 1
        elif verdict == "PASS":
            print(f"PASS {test.name} {times}", flush=True)
            counts["passed"] += 1
        elif verdict == "FAIL" and test.xfail and test.xfail_match.search(reason):
            print(f"XFAIL {test.name} {times}: {test.xfail}", flush=True)
            known.append(test.name)
        elif verdict == "FAIL" and test.xfail:
            print(f"FAIL {test.name} {times}: {reason} (marked xfail, but its pattern "
                  f"{test.xfail_match.pattern!r} does not match)", flush=True)
            counts["failed"] += 1
        elif verdict == "FAIL":
            print(f"FAIL {test.name} {times}: {reason}", flush=True)
            counts["failed"] += 1
        else:
            print(f"FAIL {test.name} {times}: runner error, {reason}", flush=True)
            counts["failed"] += 1

    # Keep the jobs busy with the most urgent ready test
    ready = sorted(first, key=priority)
    leaders = set(id(test) for test in first)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {}
        def builds_split(test):
            return args.runner == "verilate" and test.part and id(test) in leaders

        while ready or futures:
            while ready and len(futures) < max(1, args.jobs):
                with TOP_BUILD_COUNT:
                    building = TOP_BUILDS_RUNNING[0]
                choices = [test for test in ready if not (building and builds_split(test))]
                if not choices:
                    break
                test = choices[0]
                ready.remove(test)
                if builds_split(test):
                    with TOP_BUILD_COUNT:
                        TOP_BUILDS_RUNNING[0] += 1
                future = pool.submit(run_test, test, args.runner, build_root,
                                     file_lists[group_of(test)], id(test) in leaders,
                                     args.split_memory)
                futures[future] = test
            done, _ = concurrent.futures.wait(futures, timeout=5,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                test = futures.pop(future)
                ready.extend(waiting.pop(group_of(test), []))
                ready.sort(key=priority)
                report(test, future)

                # Free the disk as each group ends, because a model with
                # coverage takes up to 200 MB
                unfinished[group_of(test)] -= 1
                if args.drop_models and args.runner == "verilate" and not unfinished[group_of(test)]:
                    shutil.rmtree(model_dir(build_root, test), ignore_errors=True)

    passed, failed = counts["passed"], counts["failed"]
    summary = f"{passed} passed, {failed} failed"
    if known:
        print(f"{len(known)} known failures marked xfail, run and not counted as failed: "
              f"{', '.join(sorted(known))}")
        summary += f", {len(known)} known failures"
    print(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
