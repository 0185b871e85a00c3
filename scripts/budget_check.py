#!/usr/bin/env python3
"""Check that the boundary budgets of syn/constraint.sdc add up in wtn_top.

Reads the budget classes of the SDC and a Yosys JSON dump of wtn_top with its
units as cells, follows every unit output, wtn_top flop and block input
through the glue of wtn_top to the unit inputs and block outputs it reaches,
and fails when a receiver's budget starts before the driver's deadline, when
a path through glue has no margin, or when a unit input or block output bit
is reached from no driver. Paths that end at the flops of wtn_top are not
budgeted, and pins tied to a constant are listed, not timed.

    scripts/budget_check.py SDC JSON
"""

import json
import re
import sys
from collections import defaultdict

UNITS = ("wtn_sched", "wtn_bank", "wtn_cmd", "wtn_arb", "wtn_slot_pipe", "wtn_ecc",
         "wtn_csr", "wtn_del", "wtn_key", "wtn_cmp", "wtn_ins", "wtn_ovf", "wtn_acl_ovf")


def fail(message):
    print(f"FAIL  budgets: {message}")
    sys.exit(1)


def read_sdc(path):
    text = open(path, encoding="utf-8").read()
    block = re.search(r"^set budget_classes \{\n(.*?)^\}", text, re.M | re.S)
    ports = re.search(r"^set port_classes \{\n(.*?)^\}", text, re.M | re.S)
    if not block or not ports:
        fail(f"no budget_classes or port_classes table in {path}")
    classes = {}
    for line in block.group(1).splitlines():
        match = re.fullmatch(r"\s*(\w+)\s+\{([\d.]+) ([\d.]+)\}\s*", line)
        if not match:
            fail(f"unparsed budget class line: {line!r}")
        classes[match.group(1)] = (float(match.group(2)), float(match.group(3)))
    port_class = {}
    for line in ports.group(1).splitlines():
        words = line.split()
        if len(words) != 2 or words[1] not in classes:
            fail(f"unparsed port class line: {line!r}")
        port_class[words[0]] = words[1]
    if "data" not in classes:
        fail("no data class")
    return classes, port_class


def unit_of(cell_type):
    name = cell_type.split("\\")[-1]
    return name if name in UNITS else None


def main():
    if len(sys.argv) != 3:
        fail("usage: budget_check.py SDC JSON")
    classes, port_class = read_sdc(sys.argv[1])
    design = json.load(open(sys.argv[2], encoding="utf-8"))
    if "wtn_top" not in design["modules"]:
        fail("no wtn_top in the JSON")
    top = design["modules"]["wtn_top"]

    def budget(port):
        return classes[port_class.get(port, "data")]

    # Drivers and loads of every bit of wtn_top
    driver = {}
    loads = defaultdict(list)
    through = defaultdict(list)
    for name, port in top["ports"].items():
        for bit in port["bits"]:
            if port["direction"] == "input":
                driver[bit] = ("port", name, name)
            else:
                loads[bit].append(("port", name, name))
    units_seen = set()
    for name, cell in top["cells"].items():
        directions = cell.get("port_directions")
        if directions is None:
            fail(f"cell {name} of type {cell['type']} has no port directions")
        unit = unit_of(cell["type"])
        if unit:
            kind, owner = "unit", unit
            units_seen.add(unit)
        elif re.match(r"^\$.*dff", cell["type"]):
            kind, owner = "flop", name
        elif cell["type"].startswith("$"):
            kind, owner = "glue", name
        else:
            fail(f"cell {name} of unknown type {cell['type']}")
        inputs = []
        outputs = []
        for port, bits in cell["connections"].items():
            for bit in bits:
                if isinstance(bit, str):
                    continue
                if directions[port] == "output":
                    driver[bit] = (kind, owner, port)
                    outputs.append(bit)
                else:
                    loads[bit].append((kind, owner, port))
                    inputs.append(bit)
        if kind == "glue":
            for bit in inputs:
                through[bit].extend(outputs)
    missing = set(UNITS) - units_seen
    if missing:
        fail(f"units not found in wtn_top: {' '.join(sorted(missing))}")

    # Port class names that match no port
    port_names = set(top["ports"])
    for cell in top["cells"].values():
        if unit_of(cell["type"]):
            port_names.update(cell["connections"])
    unknown = sorted(set(port_class) - port_names)
    if unknown:
        fail(f"port_classes names no port of wtn_top or its units: {' '.join(unknown)}")

    # A block input arrives at its input delay, a flop of wtn_top is taken to
    # meet the glue class, and a unit output at its own deadline
    def deadline(kind, port):
        if kind == "unit":
            return budget(port)[0]
        if kind == "port":
            return sum(budget(port))
        return classes["glue"][0]

    # A unit input starts at its input delay, a block output must arrive by
    # its deadline
    def start(kind, port):
        if kind == "unit":
            return sum(budget(port))
        return budget(port)[0]

    worst = {}
    reached = set()
    for bit, (kind, owner, port) in driver.items():
        if kind == "glue" or port == "clk":
            continue
        due = deadline(kind, port)
        seen = set()
        stack = [(bit, 0)]
        while stack:
            current, depth = stack.pop()
            if current in seen:
                continue
            seen.add(current)
            for load_kind, load_owner, load_port in loads.get(current, []):
                if load_kind not in ("unit", "port"):
                    continue
                key = (owner if kind != "flop" else "wtn_top flop", port, load_owner, load_port)
                margin = start(load_kind, load_port) - due
                reached.add((load_owner, load_port, current))
                # The bits of one port pair may take paths of different depth,
                # and the glue rule needs the deepest
                if key in worst:
                    worst[key] = (min(margin, worst[key][0]), max(depth, worst[key][1]))
                else:
                    worst[key] = (margin, depth)
            for nxt in through.get(current, []):
                stack.append((nxt, depth + 1))

    # Every unit input and block output bit must be reached from a driver,
    # or be tied to a constant, which is listed
    untraced = []
    constants = []
    for name, port in top["ports"].items():
        if port["direction"] == "output":
            for bit in port["bits"]:
                if isinstance(bit, str):
                    constants.append(f"{name}={bit}")
                elif (name, name, bit) not in reached:
                    untraced.append(name)
    for name, cell in top["cells"].items():
        unit = unit_of(cell["type"])
        if not unit:
            continue
        for port, bits in cell["connections"].items():
            if cell["port_directions"][port] != "input" or port == "clk":
                continue
            for bit in bits:
                if isinstance(bit, str):
                    constants.append(f"{unit}.{port}={bit}")
                elif (unit, port, bit) not in reached:
                    untraced.append(f"{unit}.{port}")
    for name in sorted(set(untraced)):
        print(f"FAIL  budgets: {name} has bits that no driver reaches")
    undriven = [name for name in constants if name[-1] not in "01"]
    for name in sorted(set(undriven)):
        print(f"FAIL  budgets: {name} is undriven")
    tied = sorted(set(constants) - set(undriven))
    if tied:
        print(f"budgets: {len(tied)} constant pins, not timed: {' '.join(tied)}")

    short = sorted((value, key) for key, value in worst.items() if value[0] < -1e-9)
    glue_only = sorted((value, key) for key, value in worst.items()
                       if value[1] > 0 and value[0] < 1e-9)
    print(f"budgets: {len(worst)} connections between unit pins, wtn_top flops and block ports")
    for (margin, depth), key in short + glue_only:
        print(f"FAIL  budgets: {key[0]}.{key[1]} to {key[2]}.{key[3]} margin {margin:+.2f} "
              f"of the period through {depth} glue cells")
    tightest = min(value[0] for value in worst.values())
    print(f"budgets: tightest margin {tightest:+.2f} of the period")
    if short or glue_only or untraced or undriven:
        sys.exit(1)
    print("budgets: every connection adds up")


if __name__ == "__main__":
    main()
