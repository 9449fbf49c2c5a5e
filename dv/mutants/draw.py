#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table."""

import argparse
import hashlib
import re
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TOTAL = 30
DEFAULT_SEED = "bsr-mutants-1"
STREAM_BYTES = 1 << 20

COLUMNS = ("id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status", "note")

HEADER = """\
# Mutant table
#
# Every row below is a deliberate test bug. The runner applies it to a copy
# of rtl/ in the build folder and never to the product sources.
#
# Rows are drawn by dv/mutants/draw.py and only ever appended. A row is taken
# out only when its mutant does not build or its line is gone.
# status is one of: not run, killed, survived, equivalent, waived.
"""

# Units and the test that should catch their faults. The first row of
# dv/tests.list whose name matches the pattern is used.
UNIT_TESTS = {
    "dma": r"^dma_random_200g_s1$",
    "csr": r"^csr_regs_200g_s1$",
    "crc32": r"^parse_200g_s1$",
    "tx_encap": r"^encap_200g_s2$",
    "rx_parse": r"^parse_200g_s1$",
    "resp_rx": r"^resp_random$",
    "resp_rd": r"^resp_random$",
    "sched": r"^sched_basic$",
    "qpc": r"^qpc_random$",
    "mpt": r"^mpt_200g$",
    "cq": r"^cq_200g$",
    "req_tx": r"^req_tx_mixed$",
    "req_comp": r"^req_comp_random$",
    "timer": r"^timer_random_s1$",
    "cc": r"^cc_200g_s1$",
    "top": r"^top_random_backpressure_200g$",
}

# Files tested only through another unit's bench
FILE_UNITS = {
    "bsr_cmd_merge": "top",
    "bsr_entropy": "tx_encap",
}

# Operators in their fixed order
OPERATORS = (
    "eq_to_ne",
    "ne_to_eq",
    "lt_to_le",
    "le_to_lt",
    "gt_to_ge",
    "ge_to_gt",
    "and_to_or",
    "or_to_and",
    "inc_to_two",
    "dec_to_two",
    "drop_not",
    "flip_bit",
    "index_off",
    "bitand_to_bitor",
    "bitor_to_bitand",
)

SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|parameter|localparam|genvar|integer|for\b|"
    r"always|initial|function|endfunction|task|endtask|generate|endgenerate|`)")
DECLARATION = re.compile(r"^(wire|reg)\b")
CONDITION_START = re.compile(r"^(end\s+)?(else\s+)?(if|case|casez|casex)\s*\(")
PORT = re.compile(r"^\.([A-Za-z_]\w*)\s*\(")
PARAMETER_PORT = re.compile(r"^\.[A-Z][A-Z0-9_]*\s*\(")
CONTROL_NAME = re.compile(
    r"state|valid|ready|_en\b|_en_|enable|cnt|count|credit|busy|full|empty|grant|req\b|start|done|"
    r"stall|hold|last|first|pending|ptr|sel|_ok|hit|miss|push|pop|accept|fire|flush|drop|"
    r"err|wait|idle|active|kick|go\b|load|clear|ack|nak|retry|timer|level|head|tail|used|"
    r"free|space|room|avail|lock|owner|_we\b|^we\b|_set\b|_clr\b", re.IGNORECASE)
NUMBER_TAIL = r"(?![0-9'._a-zA-Z])"


def mask_comments(lines):
    """Blank out comments and strings, keeping columns."""
    masked = []
    in_block = False
    for line in lines:
        out = []
        i = 0
        in_string = False
        while i < len(line):
            pair = line[i:i + 2]
            if in_block:
                if pair == "*/":
                    in_block = False
                    out.append("  ")
                    i += 2
                    continue
                out.append(" ")
            elif in_string:
                if line[i] == '"':
                    in_string = False
                out.append(" ")
            elif pair == "//":
                out.append(" " * (len(line) - i))
                break
            elif pair == "/*":
                in_block = True
                out.append("  ")
                i += 2
                continue
            elif line[i] == '"':
                in_string = True
                out.append(" ")
            else:
                out.append(line[i])
            i += 1
        masked.append("".join(out))
    return masked


def depths(text):
    """Paren depth and bracket depth at each column."""
    paren = []
    bracket = []
    p = b = 0
    for char in text:
        if char in ")":
            p -= 1
        if char in "]":
            b -= 1
        paren.append(p)
        bracket.append(b)
        if char == "(":
            p += 1
        if char == "[":
            b += 1
    return paren, bracket


def assignment_split(text, paren):
    """Column just after the first assignment operator at depth 0, or None."""
    i = 0
    while i < len(text):
        char = text[i]
        if paren[i] == 0 and char == "=":
            before = text[i - 1] if i else ""
            after = text[i + 1] if i + 1 < len(text) else ""
            if after == "=" or before in "=!>":
                i += 2 if after == "=" else 1
                continue
            return i + 1
        i += 1
    return None


def binary_left(text, position):
    """True when the operator at position has an operand on its left."""
    left = text[:position].rstrip()
    return bool(left) and (left[-1].isalnum() or left[-1] in "_)]}")


def find_sites(text, start, paren, bracket, has_target):
    """Yield (operator, column, old, new) for each site at or after start."""
    region = text[start:]

    def found(pattern):
        for match in re.finditer(pattern, region):
            yield start + match.start(), match

    for column, _ in found(r"(?<![=!<>])==(?!=)"):
        yield "eq_to_ne", column, "==", "!="
    for column, _ in found(r"!=(?!=)"):
        yield "ne_to_eq", column, "!=", "=="
    for column, _ in found(r"(?<![<])<(?![<=])"):
        yield "lt_to_le", column, "<", "<="
    for column, _ in found(r"(?<![<>=!])<=(?!=)"):
        if paren[column] > 0:
            yield "le_to_lt", column, "<=", "<"
    for column, _ in found(r"(?<![>\-=])>(?![>=])"):
        yield "gt_to_ge", column, ">", ">="
    for column, _ in found(r"(?<![>])>=(?!=)"):
        yield "ge_to_gt", column, ">=", ">"
    for column, _ in found(r"&&"):
        yield "and_to_or", column, "&&", "||"
    for column, _ in found(r"\|\|"):
        yield "or_to_and", column, "||", "&&"
    for operator, sign in (("inc_to_two", r"\+"), ("dec_to_two", "-")):
        for column, match in found(sign + r"\s*(1|1'[bB]1|\d+'[dD]1)" + NUMBER_TAIL):
            if bracket[column] or not binary_left(text, column):
                continue
            one = match.group(1)
            two = "2" if one == "1" else ("2'd2" if one[:2] == "1'" else one[:-1] + "2")
            yield operator, column, match.group(0), match.group(0)[:-len(one)] + two
    for column, _ in found(r"!(?!=)"):
        yield "drop_not", column, "!", ""
    for column, _ in found(r"~(?![&|^])"):
        yield "drop_not", column, "~", ""
    if has_target:
        for column, match in found(r"1'b[01]" + NUMBER_TAIL):
            flipped = "1'b0" if match.group(0) == "1'b1" else "1'b1"
            yield "flip_bit", column, match.group(0), flipped
    for column, match in found(r"(?<=[\w\]])\[(\d+)\]"):
        index = int(match.group(1))
        moved = index - 1 if index > 0 else index + 1
        yield "index_off", column, match.group(0), f"[{moved}]"
    for column, _ in found(r"(?<![&~])&(?![&])"):
        if binary_left(text, column):
            yield "bitand_to_bitor", column, "&", "|"
    for column, _ in found(r"(?<![|~])\|(?![|])"):
        if binary_left(text, column):
            yield "bitor_to_bitand", column, "|", "&"


def scan_file(path):
    """Candidate lines of one file: {line number: [(operator, column, old, new, kind)]}."""
    lines = path.read_text().splitlines()
    masked = mask_comments(lines)
    candidates = {}
    directive_depth = 0
    statement_target = None
    condition_open = 0

    for number, text in enumerate(masked, 1):
        stripped = text.strip()
        indent = len(text) - len(text.lstrip())

        # skip conditional compilation
        if re.match(r"`(ifdef|ifndef)\b", stripped):
            directive_depth += 1
            continue
        if re.match(r"`endif\b", stripped):
            directive_depth -= 1
            continue
        if directive_depth or not stripped:
            continue

        paren, bracket = depths(text)

        # carry an if condition over several lines
        if condition_open:
            sites = [site + ("control",) for site in find_sites(text, 0, paren, bracket, False)]
            condition_open += text.count("(") - text.count(")")
            condition_open = max(condition_open, 0)
            if sites:
                candidates[number] = sites
            continue

        if SKIP_START.match(stripped) or PARAMETER_PORT.match(stripped):
            statement_target = None
            continue

        sites = []
        ternary = text.find("?")

        port = PORT.match(stripped)
        condition = CONDITION_START.match(stripped)
        if condition:
            open_count = text.count("(") - text.count(")")
            head_end = len(text)
            if open_count <= 0:
                head = text.index("(", indent)
                level = 0
                for column in range(head, len(text)):
                    level += {"(": 1, ")": -1}.get(text[column], 0)
                    if level == 0:
                        head_end = column
                        break
            else:
                condition_open = open_count
            for site in find_sites(text, indent, paren, bracket, False):
                sites.append(site + ("control" if site[1] < head_end else "data",))
            statement_target = None
        elif port:
            target = port.group(1)
            start = indent + port.end()
            kind = "control" if CONTROL_NAME.search(target) else "data"
            for site in find_sites(text, start, paren, bracket, True):
                control = kind == "control" or (ternary > 0 and site[1] < ternary)
                sites.append(site + ("control" if control else "data",))
        else:
            split = assignment_split(text, paren)
            if split is not None:
                left = text[:split - 1]
                if DECLARATION.match(stripped) or stripped.startswith("assign"):
                    left = re.sub(r"^\s*(assign|wire|reg)\b(\s*\[[^\]]*\])?", "", left)
                names = re.findall(r"[A-Za-z_]\w*", re.sub(r"^\s*[^:]*:(?!:)", "", left))
                statement_target = names[-1] if names else None
                start = split
            elif DECLARATION.match(stripped):
                statement_target = None
                continue
            else:
                start = indent
            if statement_target is None:
                continue
            kind = "control" if CONTROL_NAME.search(statement_target) else "data"
            for site in find_sites(text, start, paren, bracket, True):
                control = kind == "control" or (ternary >= start and site[1] < ternary)
                sites.append(site + ("control" if control else "data",))
            if stripped.endswith(";"):
                statement_target = None

        if sites:
            candidates[number] = sites
    return candidates


def unit_of(relative):
    name = Path(relative).stem
    if name in FILE_UNITS:
        return FILE_UNITS[name]
    if not name.startswith("bsr_"):
        return None
    name = name[len("bsr_"):]
    matches = [unit for unit in UNIT_TESTS if name == unit or name.startswith(unit + "_")]
    return max(matches, key=len) if matches else None


def read_file_list(path, include_lib):
    files = []
    for line in path.read_text().splitlines():
        text = line.split("//")[0].strip()
        if not text or text.startswith(("+", "-")):
            continue
        if text.startswith("rtl/lib/") and not include_lib:
            continue
        files.append(text)
    return files


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"draw: {path}:{number}: expected {len(COLUMNS)} columns, found {len(fields)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def test_names():
    names = []
    for line in (ROOT / "dv" / "tests.list").read_text().splitlines():
        text = line.strip()
        if text and not text.startswith("#"):
            names.append(shlex.split(text)[0])
    return names


def seeded_stream(seed, path):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_bytes(hashlib.shake_256(seed.encode()).digest(STREAM_BYTES))


def relocate(table, rows):
    """Renumber rows whose text now stands on another line of the same file."""
    gone = 0
    moved = {}
    for row in rows:
        source = (ROOT / row["file"]).read_text().splitlines()
        number = int(row["line"])
        if number <= len(source) and source[number - 1] == row["old"]:
            continue
        matches = [index + 1 for index, text in enumerate(source) if text == row["old"]]
        if len(matches) == 1:
            moved[row["id"]] = matches[0]
            print(f"draw: {row['id']} {row['file']} line {number} moved to {matches[0]}", flush=True)
        else:
            gone += 1
            print(f"draw: {row['id']} {row['file']}:{number} is gone "
                  f"({len(matches)} lines read as in the table), take the row out", flush=True)

    # rewrite only the line column of moved rows
    lines = table.read_text().splitlines(keepends=True)
    for index, line in enumerate(lines):
        fields = line.rstrip("\n").split("\t")
        if fields[0] in moved:
            fields[3] = str(moved[fields[0]])
            lines[index] = "\t".join(fields) + "\n"
    table.write_text("".join(lines))
    print(f"draw: {len(moved)} rows renumbered, {gone} gone")
    return 1 if gone else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--file-list", default=str(ROOT / "rtl" / "bsr_200g.f"))
    parser.add_argument("--seed", default=DEFAULT_SEED)
    parser.add_argument("--total", type=int, default=TOTAL)
    parser.add_argument("--include-lib", action="store_true", help="draw from rtl/lib as well")
    parser.add_argument("--units", default="", help="comma-separated units to draw from, all if empty")
    parser.add_argument("--skip", default="", help="comma-separated RTL files to leave out")
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants" / "draw"))
    parser.add_argument("--relocate", action="store_true",
                        help="renumber rows whose line moved, then stop")
    args = parser.parse_args()

    table = Path(args.table)
    rows = read_table(table)
    if args.relocate:
        return relocate(table, rows)
    work = Path(args.work)
    names = test_names()

    # collect candidates
    records = []
    sites_by_record = {}
    skipped = set(filter(None, args.skip.split(",")))
    files = [name for name in read_file_list(Path(args.file_list), args.include_lib) if name not in skipped]
    for relative in files:
        unit = unit_of(relative)
        if unit is None:
            sys.exit(f"draw: {relative} belongs to no unit, add it to UNIT_TESTS")
        if args.units and unit not in args.units.split(","):
            continue
        source = (ROOT / relative).read_text().splitlines()
        for number, sites in scan_file(ROOT / relative).items():
            record = f"{relative}:{number}"
            records.append(record)
            sites_by_record[record] = (unit, source[number - 1], sites)
    print(f"draw: {len(records)} candidate lines", flush=True)

    # every unit drawn from needs a test
    tests_of = {}
    for unit in sorted({unit for unit, _, _ in sites_by_record.values()}):
        tests = [name for name in names if re.search(UNIT_TESTS[unit], name)]
        if not tests:
            sys.exit(f"draw: unit {unit} has no test matching {UNIT_TESTS[unit]} in dv/tests.list, "
                     f"leave it out with --units")
        tests_of[unit] = tests[0]

    # shuffle once with a seeded stream
    work.mkdir(parents=True, exist_ok=True)
    stream = work / "random.bin"
    seeded_stream(args.seed, stream)
    candidates = work / "candidates.txt"
    candidates.write_text("\n".join(sorted(records)) + "\n")
    result = subprocess.run(["shuf", f"--random-source={stream}", str(candidates)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"draw: shuf failed: {result.stderr.strip()}")
    order = result.stdout.split()

    # fill each kind up to half the total
    quota = {"control": args.total // 2, "data": args.total - args.total // 2}
    for row in rows:
        if row["kind"] in quota:
            quota[row["kind"]] -= 1
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    added = []

    for record in order:
        if quota["control"] <= 0 and quota["data"] <= 0:
            break
        relative, number = record.rsplit(":", 1)
        unit, old, sites = sites_by_record[record]
        if (relative, old) in taken:
            continue
        kind = "control" if quota["control"] > 0 and any(s[4] == "control" for s in sites) else "data"
        if quota[kind] <= 0 or not any(s[4] == kind for s in sites):
            continue

        # pick an operator from the seed and the line text
        usable = [operator for operator in OPERATORS if any(s[0] == operator and s[4] == kind for s in sites)]
        digest = hashlib.sha256(f"{args.seed}\n{relative}\n{old}".encode()).digest()
        operator = usable[int.from_bytes(digest[:4], "big") % len(usable)]
        matching = [s for s in sites if s[0] == operator and s[4] == kind]
        _, column, before, after, _ = min(matching, key=lambda site: site[1])
        new = old[:column] + after + old[column + len(before):]

        row = {
            "id": f"m{next_id:03d}", "unit": unit, "file": relative, "line": number, "kind": kind,
            "operator": operator, "old": old, "new": new, "test": tests_of[unit], "status": "not run",
            "note": "",
        }
        added.append(row)
        taken.add((relative, old))
        quota[kind] -= 1
        next_id += 1
        print(f"draw: {row['id']} {unit} {relative}:{number} {kind} {operator}", flush=True)

    if quota["control"] > 0 or quota["data"] > 0:
        sys.exit(f"draw: ran out of candidate lines, {quota['control']} control and "
                 f"{quota['data']} data rows missing")

    # append the new rows
    table.parent.mkdir(parents=True, exist_ok=True)
    text = table.read_text() if table.exists() else HEADER + "\t".join(COLUMNS) + "\n"
    for row in added:
        fields = [str(row[column]) for column in COLUMNS]
        if any("\t" in field for field in fields):
            sys.exit(f"draw: {row['file']}:{row['line']} holds a tab")
        text += "\t".join(fields) + "\n"
    table.write_text(text)
    print(f"draw: {len(added)} rows added to {table}, {len(rows) + len(added)} in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
