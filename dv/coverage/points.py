#!/usr/bin/env python3
"""List the line and branch points of a build's bsr_top, each with no hit."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent

# __vlCoverInsert(counter, first, enable, file, line, column, hier, page, comment, lines, ...)
INSERT = re.compile(r'__vlCoverInsert\([^,]+, first, (?:true|false), "([^"]*)", (\d+), (\d+), '
                    r'"([^"]*)", "([^"]*)", "([^"]*)", "([^"]*)"')


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, choices=("200g", "400g"))
    parser.add_argument("--top", default="bsr_top")
    parser.add_argument("--out", required=True, help="coverage data file to write")
    args = parser.parse_args()

    out = Path(args.out)
    if not out.is_absolute():
        out = ROOT / out
    work = out.parent / f"points_{args.build}"
    work.mkdir(parents=True, exist_ok=True)

    # Translate only. The points are named in the C++, so it is never
    # compiled. The report gives these points to files that no unit bench
    # reaches, such as bsr_top.v, so that they count at 0%.
    print(f"coverage: listing the points of {args.top} ({args.build})", flush=True)
    command = ["verilator", "--cc", "--coverage-line", "--coverage-user", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "--timescale", "1ns/1ps", "-f", f"rtl/bsr_{args.build}.f",
               "-f", "dv/models/models.f", "--top-module", args.top, "-Mdir", str(work)]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                            stdin=subprocess.DEVNULL)
    if result.returncode != 0:
        tail = "\n".join((result.stdout + result.stderr).strip().splitlines()[-5:])
        print(f"coverage: FAIL Verilator could not translate {args.top} ({args.build}):\n{tail}")
        return 1

    points = {}
    for source in sorted(work.glob("*.cpp")):
        for match in INSERT.finditer(source.read_text(errors="replace")):
            name, line, column, hier, page, comment, lines = match.groups()
            kind = page.split("/")[0][2:] if page.startswith("v_") else page
            hier = args.top + hier if hier.startswith(".") else hier
            fields = [("f", name), ("l", line), ("n", column), ("t", kind), ("page", page),
                      ("o", comment), ("S", lines), ("h", hier)]
            key = "".join(f"\x01{field}\x02{value}" for field, value in fields if value != "")
            points[key] = 0
    if not points:
        print(f"coverage: FAIL no coverage point found in the translation of {args.top}")
        return 1

    with open(out, "w") as data:
        data.write("# SystemC::Coverage-3\n")
        for key in sorted(points):
            data.write(f"C '{key}' 0\n")
    print(f"coverage: {len(points)} points of {args.top} ({args.build}) in {out.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
