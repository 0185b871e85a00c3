#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original unit with a SymbiYosys miter.

Usage: mutant_equiv.py COPY UNIT FILE [OPTION...]. COPY holds the mutated rtl/;
the original is the repository's rtl/. Both units are built at the reduced
configuration from the same reset state, and every output is compared in every
cycle after reset. The proof is abc pdr (unbounded), so PASS means no input
sequence tells them apart.

Options, from the third column of mutants/equivalent.tsv: define=NAME adds a
define, source=PATH a model file, param=NAME=VALUE sets or adds a parameter, and
compare_after=EXPR compares the outputs only in the cycle after EXPR (over the
inputs) held, for a unit whose outputs are defined only then. A model file is
read without its initial blocks (the macro models fill themselves with
$urandom), so both sides start from the same zero contents.
"""

import re
import subprocess
import sys
from pathlib import Path

REDUCED = ("NUM_BANKS=2,SET_BITS=3,WAYS=2,V4_BITS=8,V6_BITS=8,VRF_BITS=2,NH_BITS=4,"
           "OVF_DEPTH=4,REPAIR_DEPTH=2")
PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+|reg\s+)?(\[[^\]]+\])?\s*([A-Za-z_]\w*)\s*;", re.M)


def miter(unit, body, extra_params=(), compare_after=None):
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
    has_reset = any(n == "rst_n" for _, _, n in ports)
    lines = ["module wtn_equiv_miter #(" +
             ", ".join(f"parameter {k} = {v}" for k, v in params) + ") ("]
    lines.append(",\n".join(f"    {n}" for d, _, n in ports if d == "input"))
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
    lines += [f"  input {w} {n};" for d, w, n in ports if d == "input"]
    overrides = ", ".join(f".{k}({k})" for k, _ in params if k in declared)
    for side, module in (("a", unit), ("b", unit + "_mutant")):
        lines += [f"  wire {w} {side}_{n};" for d, w, n in ports if d == "output"]
        connections = ",\n".join(
            f"      .{n}({n if d == 'input' else side + '_' + n})" for d, _, n in ports)
        lines.append(f"  {module} #({overrides}) u_{side} (\n{connections}\n  );")
    lines += ["  reg started = 1'b0;",
              "  always @(posedge clk) started <= 1'b1;"]
    if has_reset:
        lines.append("  always @(*) if (!started) assume (!rst_n);")
    check = "started && rst_n" if has_reset else "started"
    if compare_after:
        lines += ["  reg compare = 1'b0;", f"  always @(posedge clk) compare <= {compare_after};"]
        check += " && compare"
    lines += ["  always @(posedge clk) begin",
              f"    if ({check}) begin"]
    lines += [f"      assert (a_{n} == b_{n});" for d, _, n in ports if d == "output"]
    lines += ["    end", "  end", "endmodule"]
    return "\n".join(lines) + "\n"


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


def main():
    copy, unit, file = Path(sys.argv[1]).resolve(), sys.argv[2], sys.argv[3]
    root = Path.cwd()
    defines, models, extra_params, compare_after = [], [], [], None
    for option in sys.argv[4:]:
        key, _, value = option.partition("=")
        if key == "define":
            defines.append(value)
        elif key == "source":
            models.append(value)
        elif key == "param":
            extra_params.append(value.split("=", 1))
        elif key == "compare_after":
            compare_after = value
        else:
            sys.exit(f"mutant_equiv: unknown option {option}")
    work = copy / "equiv"
    work.mkdir(exist_ok=True)

    original = (root / file).read_text()
    body = original[original.index(f"module {unit} "):]
    mutated = (copy / file).read_text().replace(f"module {unit} #(", f"module {unit}_mutant #(", 1)
    (work / "mutant.v").write_text(mutated)
    (work / "miter.sv").write_text(miter(unit, body, extra_params, compare_after))
    for index, model in enumerate(models):
        target = work / f"model{index}_{Path(model).name}"
        target.write_text(without_initial((root / model).read_text()))
        models[index] = str(target)

    sources = [str(root / f) for f in (root / "rtl/wtn.f").read_text().split()
               if f.endswith(".v")]
    script = "\n".join([
        "[options]", "mode prove", "", "[engines]", "abc pdr", "", "[script]",
        f"read_slang -I {root / 'rtl'} " + "".join(f"-D {name} " for name in defines) +
        " ".join(sources + models) + " mutant.v miter.sv --top wtn_equiv_miter",
        "prep -flatten -top wtn_equiv_miter", "memory_map", "opt", "techmap", "opt -fast",
        "setundef -undriven -anyseq", "setundef -zero", "setundef -init -zero", "",
        "[files]", "mutant.v", "miter.sv", ""])
    (work / "equiv.sby").write_text(script)
    run = subprocess.run(["sby", "-f", "equiv.sby"], cwd=work, capture_output=True, text=True)
    (work / "equiv.log").write_text(run.stdout + run.stderr)
    verdict = "PASS" if "DONE (PASS" in run.stdout else "FAIL"
    print(f"{verdict} equivalence of {unit} mutant, see {work / 'equiv.log'}")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
