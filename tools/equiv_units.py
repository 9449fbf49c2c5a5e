#!/usr/bin/env python3
"""Prove the synthesized netlist of every unit of a top equal to its RTL."""

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

TOOLS_DIR = os.path.dirname(os.path.abspath(__file__))
INSTANCE = re.compile(r"^\s*(bsr_\w+)\s*(#\s*\((?P<params>.*?)\))?\s*(?P<name>u_\w+)\s*\(",
                      re.M | re.S)
PARAMETER = re.compile(r"\.(\w+)\s*\(([^()]*)\)")
LOCALPARAM = re.compile(r"^\s*localparam\s+(?:integer\s+)?(\w+)\s*=\s*([^;]+);", re.M)
DEFINE = re.compile(r"^\s*`define\s+(\w+)\s+([^\n/]+)", re.M)


class ParameterError(Exception):
    pass


def read_defines(filelist):
    """Collect the plain integer macros of the include folders of a file list."""
    defines = {}
    with open(filelist) as handle:
        for line in handle:
            line = line.strip()
            if not line.startswith("+incdir+"):
                continue
            for folder in line[len("+incdir+"):].strip("+").split("+"):
                for name in sorted(os.listdir(folder)):
                    if name.endswith(".vh"):
                        with open(os.path.join(folder, name)) as header:
                            for macro, value in DEFINE.findall(header.read()):
                                defines.setdefault(macro, value.strip())
    return defines


def evaluate(text, localparams, defines, depth=0):
    """Reduce a parameter value to an integer from the top's localparams and macros."""
    if depth > 20:
        raise ParameterError(f"{text}: too deep")

    def expand(match):
        word = match.group(0)
        if word.startswith("`"):
            if word[1:] not in defines:
                raise ParameterError(f"macro {word} not found")
            return str(evaluate(defines[word[1:]], localparams, defines, depth + 1))
        if word in localparams:
            return str(evaluate(localparams[word], localparams, defines, depth + 1))
        raise ParameterError(f"{word} is not a localparam of the top")

    expression = re.sub(r"`?[A-Za-z_]\w*", expand, text)
    if not re.fullmatch(r"[\d\s+\-*()]+", expression):
        raise ParameterError(f"{text} does not reduce to an integer")
    return int(eval(expression))


def units_of(top_file, filelist):
    """List (instance, module, parameters) for every unit that the top instantiates."""
    with open(top_file) as handle:
        text = re.sub(r"//[^\n]*", "", handle.read())
    localparams = dict(LOCALPARAM.findall(text))
    defines = read_defines(filelist)
    units = []
    for match in INSTANCE.finditer(text):
        parameters = []
        for name, value in PARAMETER.findall(match.group("params") or ""):
            parameters.append(f"{name}={evaluate(value, localparams, defines)}")
        units.append((match.group("name"), match.group(1), tuple(parameters)))
    return units


def run_step(step, filelist, module, parameters, folder, wall):
    environment = dict(os.environ, EQUIV_STEP=step, EQUIV_WALL=str(wall),
                       SYNTH_PARAMETERS=" ".join(parameters))
    start = time.monotonic()
    result = subprocess.run([os.path.join(TOOLS_DIR, "equiv_unit.sh"), filelist, module, folder],
                            env=environment, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, stdin=subprocess.DEVNULL)
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, f"{step}.log"), "w") as log:
        log.write(result.stdout)
    return result.returncode, time.monotonic() - start


def read_verdict(folder):
    path = os.path.join(folder, "verdict")
    if not os.path.isfile(path):
        return "fail", "no verdict written"
    with open(path) as handle:
        verdict, _, detail = handle.read().strip().partition("\t")
    if verdict not in ("pass", "fail", "undecided"):
        return "fail", f"verdict {verdict!r} not understood"
    return verdict, detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("filelist")
    parser.add_argument("top_file", help="RTL file of the top, whose unit instances are checked")
    parser.add_argument("build_dir")
    parser.add_argument("--units", nargs="*", help="check only these modules")
    parser.add_argument("--checks", type=int, default=1, help="checks that run at once")
    parser.add_argument("--wall", type=int, default=1800, help="seconds for each check")
    args = parser.parse_args()

    try:
        units = units_of(args.top_file, args.filelist)
    except ParameterError as error:
        print(f"equiv: FAIL: parameter of {args.top_file}: {error}", flush=True)
        return 1
    if not units:
        print(f"equiv: FAIL: no unit instance found in {args.top_file}", flush=True)
        return 1

    # Check each module and parameter set once
    jobs = {}
    for instance, module, parameters in units:
        if args.units and module not in args.units:
            continue
        jobs.setdefault((module, parameters), []).append(instance)
    print(f"equiv: {len(jobs)} checks for {sum(len(v) for v in jobs.values())} instances", flush=True)

    # Synthesize one unit at a time and let the checks run behind
    results = {}
    futures = {}
    with ThreadPoolExecutor(max_workers=args.checks) as pool:
        for index, (key, instances) in enumerate(jobs.items()):
            module, parameters = key
            folder = os.path.join(args.build_dir, f"{module}_{index}")
            label = f"{module} ({', '.join(instances)}{'; ' + ' '.join(parameters) if parameters else ''})"
            print(f"equiv: synthesizing {label}", flush=True)
            status, seconds = run_step("synth", args.filelist, module, parameters, folder, args.wall)
            if status != 0:
                print(f"equiv: FAIL {module}: synthesis failed after {seconds:.0f} s "
                      f"(log {folder}/synth.log)", flush=True)
                results[key] = ("fail", f"synthesis failed, {folder}/synth.log", seconds)
                continue
            print(f"equiv: synthesized {module} in {seconds:.0f} s, checking", flush=True)

            def check(module=module, parameters=parameters, folder=folder, synth_seconds=seconds):
                _, seconds = run_step("check", args.filelist, module, parameters, folder, args.wall)
                verdict, detail = read_verdict(folder)
                print(f"equiv: {verdict.upper()} {module} (check {seconds:.0f} s, {detail})", flush=True)
                return verdict, detail, synth_seconds + seconds

            futures[key] = pool.submit(check)
        for key, future in futures.items():
            results[key] = future.result()

    # Summarize
    print("\nequiv: summary")
    print(f"{'Unit':22} {'Instances':34} {'Verdict':10} {'Time (s)':>9}")
    failed = 0
    for key, instances in jobs.items():
        verdict, detail, seconds = results[key]
        failed += verdict != "pass"
        print(f"{key[0]:22} {', '.join(instances):34} {verdict:10} {seconds:9.0f}")
    print(f"equiv: {len(jobs) - failed} of {len(jobs)} pass", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
