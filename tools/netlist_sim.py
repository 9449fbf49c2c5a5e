#!/usr/bin/env python3
"""Run a synthesized netlist of bsr_top in a top-level row and in the reset bench."""

import argparse
import glob
import os
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

# Run the cells without their timing blocks
SIM_ARGS = ["-nospecify"]


def cell_models():
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        raise RuntimeError("FLOW_HOME is not set")
    folder = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(glob.glob(str(folder / "asap7sc7p5t_*_RVT_*.v")))
    if len(models) < 5:
        raise RuntimeError(f"ASAP7 RVT cell models not found in {folder}")
    return models + [str(folder / "empty.v")]


def port_checkers():
    """Checkers that bind to nothing, which the benches bind to the ports of bsr_top."""
    checkers = []
    for path in sorted((ROOT / "dv" / "checkers").glob("*.sv")):
        text = path.read_text()
        if not any(line.lstrip().startswith("bind ") for line in text.splitlines()):
            checkers.append(str(path.relative_to(ROOT)))
    return checkers


def write_list(path, build, netlist, bench_entries):
    """File list of the netlist in place of the RTL of one build."""
    options = []
    for line in (ROOT / "rtl" / f"bsr_{build}.f").read_text().splitlines():
        if line.strip().startswith("+"):
            options.append(line.strip())
    entries = options + [netlist] + [f"-v {model}" for model in cell_models()]
    entries += ["-f dv/models/models.f"] + bench_entries
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(entries) + "\n")
    return path


def simulate(name, file_list, top, seed, folder, extra):
    command = [str(ROOT / "tools" / "sim.sh"), str(file_list), top, str(seed), str(folder)]
    command += extra + SIM_ARGS
    print(f"netlist: {name}: {' '.join(command[1:])}", flush=True)
    start = time.monotonic()
    result = subprocess.run(command, cwd=ROOT, stdin=subprocess.DEVNULL)
    seconds = time.monotonic() - start
    verdict = "PASS" if result.returncode == 0 else "FAIL"
    print(f"netlist: {verdict} {name} after {seconds:.0f} s (log {folder}/sim.log)", flush=True)
    return result.returncode == 0, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, choices=run_tests.BUILDS)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--row", required=True, help="top-level row of dv/tests.list")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--reset-cycles", type=int, default=2000,
                        help="cycles after reset in which the control outputs are checked")
    args = parser.parse_args()

    build_dir = Path(args.build_dir)
    if not build_dir.is_absolute():
        build_dir = ROOT / build_dir
    netlist = Path(args.netlist).resolve()
    if not netlist.is_file():
        print(f"netlist: FAIL: {netlist} not found, run synthesis first", flush=True)
        return 1

    tests, errors = run_tests.read_list(ROOT / "dv" / "tests.list")
    if errors:
        print("\n".join(errors), flush=True)
        return 1
    rows = [test for test in tests if test.name == args.row]
    if not rows:
        print(f"netlist: FAIL: row {args.row} is not in dv/tests.list", flush=True)
        return 1
    row = rows[0]
    if row.build != args.build:
        print(f"netlist: FAIL: row {row.name} is a {row.build} row, not {args.build}", flush=True)
        return 1

    try:
        # Run the row with its own plusargs and files in this folder
        row_dir = build_dir / row.name
        row_list = write_list(build_dir / "lists" / f"{row.top}.f", args.build, str(netlist),
                              port_checkers() + [f"-f {row.file_list}"])
        own = f"build/tests/{row.name}/"
        extra = [arg.replace(own, f"{row_dir.relative_to(ROOT)}/") for arg in row.plusargs]
        extra += [f"--random-init={module}" for module in row.random_modules]
        row_passed, row_seconds = simulate(row.name, row_list.relative_to(ROOT), row.top, row.seed,
                                           row_dir.relative_to(ROOT), extra)

        # Leave reset from unknown values
        reset_dir = build_dir / "xreset"
        reset_list = write_list(build_dir / "lists" / "tb_top_xreset.f", args.build, str(netlist),
                                ["dv/top/tb_top_xreset.sv"])
        reset_passed, reset_seconds = simulate("reset from X", reset_list.relative_to(ROOT),
                                               "tb_top_xreset", 1, reset_dir.relative_to(ROOT),
                                               [f"+cycles={args.reset_cycles}"])
    except RuntimeError as error:
        print(f"netlist: FAIL: {error}", flush=True)
        return 1

    print(f"netlist: {args.build}: {row.name} {'PASS' if row_passed else 'FAIL'} ({row_seconds:.0f} s), "
          f"reset from X {'PASS' if reset_passed else 'FAIL'} ({reset_seconds:.0f} s)", flush=True)
    return 0 if row_passed and reset_passed else 1


if __name__ == "__main__":
    sys.exit(main())
