#!/usr/bin/env python3
"""Reset fanout of a top, per unit instance."""

import argparse
import json
import os
import re
import subprocess
import sys
import time

FLOP_TYPES = {
    "$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$aldff", "$aldffe",
    "$dffsr", "$dffsre",
}
LATCH_TYPES = {"$dlatch", "$adlatch", "$dlatchsr"}
MEMORY_TYPES = {"$mem_v2", "$mem"}
RESET_PORTS = ("SRST", "ARST", "CLR", "SET")
BITWISE_TYPES = {"$and", "$or", "$xor", "$xnor", "$not", "$mux", "$bwmux", "$buf", "$pos"}
FROM_PIN = 1
FROM_COPY = 2
COLUMNS = ("reset", "logic", "pin", "plain", "arrays", "copies")


class ReportError(Exception):
    pass


def read_models(path):
    models = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^-v\s+(\S+)$", line)
            if not match:
                raise ReportError(f"{path}:{number}: line not understood: {line!r}")
            models.append(match.group(1))
    return models


def elaborate(filelist, top, models, build_dir, reset):
    # Read the macro models as black boxes and fold synchronous resets into
    # the flops, so that every reset shows as the SRST pin of a flop
    blackboxes = " ".join(f"--blackboxed-module {os.path.splitext(os.path.basename(model))[0]}"
                          for model in models)
    netlist = os.path.join(build_dir, "elab.json")
    script = os.path.join(build_dir, "elab.ys")
    with open(script, "w") as handle:
        handle.write(f"read_slang -f {filelist} --top {top} {' '.join(models)} {blackboxes}\n")
        handle.write("opt_clean\nopt_expr\nopt_clean\nopt_dff -nodffe\nmemory_collect\nopt_clean\n")
        handle.write(f"write_json {netlist}\n")
    if os.path.exists(netlist):
        os.remove(netlist)
    log = os.path.join(build_dir, "elab.log")
    print(f"reset: elaborating {top} from {filelist}", flush=True)
    start = time.time()
    result = subprocess.run(["yosys", "-q", "-l", log, "-s", script],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    print(f"reset: elaboration took {time.time() - start:.0f} s", flush=True)
    if result.returncode != 0:
        errors = [line for line in result.stdout.splitlines() if "ERROR" in line]
        raise ReportError(f"elaboration failed (exit {result.returncode}): "
                          f"{errors[0] if errors else 'see ' + log}")
    if not os.path.isfile(netlist):
        raise ReportError(f"elaboration wrote no {netlist}")
    return netlist


def bit_names(module):
    """Name each net bit, preferring register names over the wires that copy them."""
    names = {}
    for name, net in module["netnames"].items():
        if name.startswith("$"):
            continue
        rank = (name.endswith("_reg") or re.search(r"_reg\[", name) is not None,
                name.count("."))
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, str):
                continue
            if bit not in names or rank > names[bit][0]:
                names[bit] = (rank, name, index)
    return {bit: (name, index) for bit, (rank, name, index) in names.items()}


def parameter(cell, name):
    """Read an integer parameter, which the netlist writes as a binary string."""
    value = cell["parameters"].get(name)
    if isinstance(value, int):
        return value
    if isinstance(value, str) and re.fullmatch(r"[01]+", value):
        return int(value, 2)
    raise ReportError(f"cell of type {cell['type']} has no integer {name}: {value!r}")


def instance_of(name, top):
    return name.split(".", 1)[0] if "." in name else top


def cell_drivers(cell):
    """Yield each output bit of a logic cell with the input bits it reads."""
    directions = cell["port_directions"]
    connections = cell["connections"]
    outputs = [bits for pin, bits in connections.items() if directions.get(pin) == "output"]
    if cell["type"] in BITWISE_TYPES:
        # Bit i of the output reads bit i of each data input and every select bit
        data = [connections[pin] for pin in ("A", "B") if pin in connections]
        select = [bit for bit in connections.get("S", []) if not isinstance(bit, str)]
        for bits in outputs:
            for index, bit in enumerate(bits):
                reads = list(select)
                for word in data:
                    if word:
                        source = word[min(index, len(word) - 1)]
                        if not isinstance(source, str):
                            reads.append(source)
                yield bit, reads
        return
    reads = [bit for pin, bits in connections.items() if directions.get(pin) == "input"
             for bit in bits if not isinstance(bit, str)]
    for bits in outputs:
        for bit in bits:
            yield bit, reads


def analyze(netlist, top, reset):
    with open(netlist) as handle:
        try:
            design = json.load(handle)
        except json.JSONDecodeError as error:
            raise ReportError(f"{netlist}: {error}")
    module = design.get("modules", {}).get(top)
    if module is None:
        raise ReportError(f"{netlist} holds no module {top}")
    port = module["ports"].get(reset)
    if port is None or port["direction"] != "input" or len(port["bits"]) != 1:
        raise ReportError(f"{top} has no one-bit input {reset}")
    reset_bit = port["bits"][0]

    # Drivers of every net bit, for the walk back to the reset pin
    drivers = {}
    flops = []
    memories = []
    latch_bits = 0
    for name, cell in module["cells"].items():
        kind = cell["type"]
        if kind in FLOP_TYPES:
            flops.append(cell)
            continue
        if kind in MEMORY_TYPES:
            memories.append(cell)
            continue
        if kind in LATCH_TYPES:
            latch_bits += len(cell["connections"]["Q"])
            continue
        if "CLK" in cell["connections"]:
            raise ReportError(f"clocked cell {name} of type {kind} is not understood")
        if "port_directions" not in cell:
            raise ReportError(f"cell {name} of type {kind} has no port directions")
        for bit, reads in cell_drivers(cell):
            if not isinstance(bit, str):
                drivers[bit] = reads
    if not flops:
        raise ReportError(f"{top} elaborated without a single flop")

    # Reset copies are flops whose data come from the reset alone, through
    # wiring and earlier copies, so a reset pipeline of any depth is found
    reset_nets = {reset_bit: FROM_PIN}

    def only_reset(bit):
        stack = [bit]
        seen = set()
        while stack:
            current = stack.pop()
            if current in seen or current in reset_nets:
                continue
            seen.add(current)
            reads = drivers.get(current)
            if not reads:
                return False
            stack.extend(reads)
        return True

    copies = set()
    changed = True
    while changed:
        changed = False
        for cell in flops:
            d_bits = cell["connections"]["D"]
            if id(cell) in copies or any(isinstance(bit, str) for bit in d_bits):
                continue
            if all(only_reset(bit) for bit in d_bits):
                copies.add(id(cell))
                for bit in cell["connections"]["Q"]:
                    reset_nets[bit] = FROM_COPY
                changed = True

    # Which reset nets reach each bit through logic, as FROM_PIN | FROM_COPY
    reach = {}

    def reached(bit):
        if bit in reach:
            return reach[bit]
        stack = [(bit, False)]
        while stack:
            current, expanded = stack.pop()
            if current in reach and not expanded:
                continue
            if current in reset_nets:
                reach[current] = reset_nets[current]
                continue
            reads = drivers.get(current, ())
            if not expanded:
                # Mark the bit first so that a loop of logic ends here
                reach[current] = 0
                stack.append((current, True))
                stack.extend((read, False) for read in reads if read not in reach)
                continue
            flags = 0
            for read in reads:
                flags |= reach.get(read, 0)
            reach[current] = flags
        return reach[bit]

    def pins_reached(cell, pins):
        flags = 0
        for pin in pins:
            for bit in cell["connections"].get(pin, []):
                if not isinstance(bit, str):
                    flags |= reached(bit)
        return flags

    names = bit_names(module)
    rows = {}

    def row(instance):
        return rows.setdefault(instance, dict.fromkeys(COLUMNS, 0))

    for cell in flops:
        q_bits = cell["connections"]["Q"]
        named = [names.get(bit) for bit in q_bits if not isinstance(bit, str)]
        if not named or any(entry is None for entry in named):
            raise ReportError(f"flop of type {cell['type']} drives a net without a name")
        counts = row(instance_of(named[0][0], top))
        width = len(q_bits)
        if id(cell) in copies:
            counts["copies"] += width
            continue
        reset_flags = pins_reached(cell, RESET_PORTS)
        data_flags = pins_reached(cell, ("D", "EN"))
        if reset_flags:
            counts["reset"] += width
        elif data_flags:
            counts["logic"] += width
        else:
            counts["plain"] += width
        if (reset_flags | data_flags) & FROM_PIN:
            counts["pin"] += width

    for cell in memories:
        if parameter(cell, "WR_PORTS") == 0:
            continue
        memory_id = cell["parameters"].get("MEMID")
        if not isinstance(memory_id, str):
            raise ReportError(f"memory cell without MEMID: {cell['parameters']}")
        counts = row(instance_of(memory_id.lstrip("\\"), top))
        bits = parameter(cell, "WIDTH") * parameter(cell, "SIZE")
        counts["arrays"] += bits
        write_flags = pins_reached(cell, ("WR_EN", "WR_ADDR", "WR_DATA"))
        if write_flags:
            counts["logic"] += bits
        if write_flags & FROM_PIN:
            counts["pin"] += bits
    return rows, latch_bits


def print_table(top, build, rows, latch_bits):
    headings = ("reset", "reset logic", "from pin", "no reset", "array", "copies")
    print()
    print(f"{top} {build}: register bits per unit instance")
    print(f"{'instance':<14}" + "".join(f" {heading:>11}" for heading in headings))
    totals = dict.fromkeys(COLUMNS, 0)
    for instance in sorted(rows):
        counts = rows[instance]
        for column in COLUMNS:
            totals[column] += counts[column]
        print(f"{instance:<14}" + "".join(f" {counts[column]:>11,}" for column in COLUMNS))
    print(f"{'total':<14}" + "".join(f" {totals[column]:>11,}" for column in COLUMNS))
    print(f"latch bits in the elaboration: {latch_bits:,}")
    return totals


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", action="append", required=True,
                        help="NAME=FILELIST, once for each build")
    parser.add_argument("--top", default="bsr_top")
    parser.add_argument("--reset", default="rst")
    parser.add_argument("--models", default="dv/models/models.f")
    parser.add_argument("--build-dir", default="build/reset_report")
    arguments = parser.parse_args()

    failed = []
    for entry in arguments.build:
        if "=" not in entry:
            print(f"reset: FAIL build {entry!r} is not NAME=FILELIST", flush=True)
            return 1
        build, filelist = entry.split("=", 1)
        build_dir = os.path.join(arguments.build_dir, build)
        os.makedirs(build_dir, exist_ok=True)
        try:
            models = read_models(arguments.models)
            netlist = elaborate(filelist, arguments.top, models, build_dir, arguments.reset)
            print(f"reset: counting {build}", flush=True)
            rows, latch_bits = analyze(netlist, arguments.top, arguments.reset)
            totals = print_table(arguments.top, build, rows, latch_bits)
            if totals["reset"] == 0:
                raise ReportError("no register bit takes the reset")
        except (ReportError, OSError, KeyError) as error:
            print(f"reset: FAIL {build}: {error}", flush=True)
            failed.append(build)
    if failed:
        print(f"reset: FAIL {' '.join(failed)}")
        return 1
    print(f"reset: PASS {len(arguments.build)} builds")
    return 0


if __name__ == "__main__":
    sys.exit(main())
