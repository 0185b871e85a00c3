#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original unit with eqy.

Usage: mutant_equiv.py COPY UNIT FILE [OPTION...]. COPY holds the mutated rtl/;
the original is the repository's rtl/. Gold and gate are the same small wrapper
around the unit at the reduced configuration, read from rtl/ and from COPY/rtl/.
The wrapper holds rst_n low in the first cycle. Only its ports are matched, so
the whole unit is one partition, and eqy's sby strategy proves it with abc
(&scorr and scorr pair the registers of the two sides, then pdr, unbounded).
PASS means no input sequence tells them apart.

Options, from the third column of mutants/equivalent.tsv: define=NAME adds a
define, source=PATH a model file, param=NAME=VALUE sets or adds a parameter, and
expose_after=EXPR makes the wrapper drive the outputs only in the cycle after
EXPR (over the inputs) held, and zero in every other cycle, for a unit whose
outputs are defined only then. A model file is read without its initial blocks
(the macro models fill themselves with $urandom).
"""

import os
import re
import subprocess
import sys
from pathlib import Path

REDUCED = ("NUM_BANKS=2,SET_BITS=3,WAYS=2,V4_BITS=8,V6_BITS=8,VRF_BITS=2,NH_BITS=4,"
           "OVF_DEPTH=4,REPAIR_DEPTH=2,ACL_ID_BITS=2,RANGE_CHECKERS=2,ACL_OVF_DEPTH=4")
PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+|reg\s+)?(\[[^\]]+\])?\s*([A-Za-z_]\w*)\s*;", re.M)
TOP = "wtn_equiv_wrapper"
# Wall-clock limit of the proof in seconds; a proof that reaches it fails
TIMEOUT = 1800


def wrapper(unit, body, extra_params=(), expose_after=None):
    """The wrapper's text and its port names."""
    header = body[body.index(") (") + 3:body.index(");")]
    names = set(re.findall(r"[A-Za-z_]\w*", header))
    ports = [(m.group(1), m.group(2) or "", m.group(3)) for m in PORT.finditer(body)
             if m.group(3) in names]
    if not ports:
        # ANSI header: the declarations are in the port list itself
        ports = [(m.group(1), m.group(2) or "", m.group(3)) for m in re.finditer(
            r"(input|output)\s+(?:wire\s+|reg\s+)?(\[[^\]]+\])?\s*([A-Za-z_]\w*)", header)]
    declared = set(re.findall(r"parameter\s+([A-Za-z_]\w*)", body[:body.index(") (")]))
    params = [kv.split("=") for kv in REDUCED.split(",")]
    for name, value in extra_params:
        params = [[k, v] for k, v in params if k != name] + [[name, value]]
    lines = [f"module {TOP} #(" + ", ".join(f"parameter {k} = {v}" for k, v in params) + ") ("]
    lines.append(",\n".join(f"    {n}" for _, _, n in ports))
    lines.append(");")
    lines.append('  `include "wtn_defs.vh"')

    # Local parameters the port widths need, with those they are built from
    local = {}
    for m in re.finditer(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?([A-Za-z_]\w*)[^;]*;", body, re.M):
        local.setdefault(m.group(1), m.group(0))
    needed = set()
    pending = set(re.findall(r"[A-Za-z_]\w*", " ".join(w for _, w, _ in ports)))
    while pending:
        name = pending.pop()
        if name in local and name not in needed:
            needed.add(name)
            pending |= set(re.findall(r"[A-Za-z_]\w*", local[name].split("=", 1)[1]))
    lines += [text for name, text in local.items() if name in needed]
    lines += [f"  {d} {w} {n};" for d, w, n in ports]

    # Reset in the first cycle
    connected = {n: n for _, _, n in ports}
    if "rst_n" in connected:
        lines += ["  reg started = 1'b0;",
                  "  always @(posedge clk) started <= 1'b1;",
                  "  wire unit_rst_n = rst_n && started;"]
        connected["rst_n"] = "unit_rst_n"

    # Outputs only where the unit defines them
    if expose_after:
        lines += ["  reg exposed = 1'b0;", f"  always @(posedge clk) exposed <= {expose_after};"]
        for d, w, n in ports:
            if d == "output":
                lines += [f"  wire {w} unit_{n};", f"  assign {n} = exposed ? unit_{n} : 0;"]
                connected[n] = f"unit_{n}"

    overrides = ", ".join(f".{k}({k})" for k, _ in params if k in declared)
    connections = ",\n".join(f"      .{n}({connected[n]})" for _, _, n in ports)
    lines += [f"  {unit} #({overrides}) u_unit (\n{connections}\n  );", "endmodule"]
    return "\n".join(lines) + "\n", [n for _, _, n in ports]


def without_initial(text):
    """The text with every initial block removed."""
    out, depth, skipping = [], 0, False
    for line in text.split("\n"):
        code = line.split("//")[0]
        if not skipping and re.match(r"\s*initial\b", code):
            skipping, depth = True, 0
        if skipping:
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if depth <= 0 and (re.search(r"\bend\b", code) or code.rstrip().endswith(";")):
                skipping = False
            continue
        out.append(line)
    return "\n".join(out)


def read_script(tree, defines, models, wrapper_file):
    """Yosys commands that read one side. Every register and RAM word starts at
    zero on both sides, because scorr pairs only registers that start alike, and
    with eqy's three-valued gold pdr alone had not finished m55 in nine CPU
    minutes."""
    sources = [str(tree / f) for f in (tree / "rtl/wtn.f").read_text().split()
               if f.endswith(".v")]
    return [f"read_slang -I {tree / 'rtl'} " + "".join(f"-D {name} " for name in defines) +
            " ".join(sources + models + [str(wrapper_file)]) + f" --top {TOP}",
            f"prep -flatten -top {TOP}", "memory_map", "opt", "techmap", "opt -fast",
            "setundef -undriven -zero", "setundef -zero", "setundef -init -zero"]


def main():
    copy, unit, file = Path(sys.argv[1]).resolve(), sys.argv[2], sys.argv[3]
    root = Path.cwd()
    defines, models, extra_params, expose_after = [], [], [], None
    for option in sys.argv[4:]:
        key, _, value = option.partition("=")
        if key == "define":
            defines.append(value)
        elif key == "source":
            models.append(value)
        elif key == "param":
            extra_params.append(value.split("=", 1))
        elif key == "expose_after":
            expose_after = value
        else:
            sys.exit(f"mutant_equiv: unknown option {option}")
    work = copy / "equiv"
    work.mkdir(exist_ok=True)

    original = (root / file).read_text()
    body = original[original.index(f"module {unit} "):]
    text, ports = wrapper(unit, body, extra_params, expose_after)
    (work / "wrapper.v").write_text(text)
    for index, model in enumerate(models):
        target = work / f"model{index}_{Path(model).name}"
        target.write_text(without_initial((root / model).read_text()))
        models[index] = str(target)

    config = ["[gold]", *read_script(root, defines, models, work / "wrapper.v"), "",
              "[gate]", *read_script(copy, defines, models, work / "wrapper.v"), "",
              "[match *]", "nodefault", "gold-match " + ",".join(ports), "",
              "[collect *]", "group *", "",
              "[strategy sequential]", "use sby",
              "engine abc &get -n; &scorr; &put; scorr; pdr", "xprop off",
              f"timeout {TIMEOUT}", ""]
    (work / "equiv.eqy").write_text("\n".join(config))

    # The caller's make flags would reach the make that eqy runs
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    run = subprocess.run(["eqy", "-f", "equiv.eqy"], cwd=work, env=environment,
                         capture_output=True, text=True, stdin=subprocess.DEVNULL)
    (work / "equiv.log").write_text(run.stdout + run.stderr)

    # A pass needs exactly one partition, proved
    partitions = work / "equiv/partition.list"
    count = len(partitions.read_text().splitlines()) if partitions.exists() else 0
    proved = (run.returncode == 0 and count == 1 and (work / "equiv/PASS").exists()
              and "DONE (PASS" in run.stdout)
    verdict = "PASS" if proved else "FAIL"
    print(f"{verdict} equivalence of {unit} mutant, see {work / 'equiv.log'}")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
