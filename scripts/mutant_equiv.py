#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original unit with a SymbiYosys miter.

Usage: mutant_equiv.py COPY UNIT FILE. COPY holds the mutated rtl/; the original is
the repository's rtl/. Both units are built at the reduced configuration from the
same reset state, and every output is compared in every cycle after reset. The
proof is abc pdr (unbounded), so PASS means no input sequence tells them apart.
"""

import re
import subprocess
import sys
from pathlib import Path

REDUCED = ("NUM_BANKS=2,SET_BITS=3,WAYS=2,V4_BITS=8,V6_BITS=8,VRF_BITS=2,NH_BITS=4,"
           "OVF_DEPTH=4,REPAIR_DEPTH=2")
PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+|reg\s+)?(\[[^\]]+\])?\s*([A-Za-z_]\w*)\s*;", re.M)


def miter(unit, body):
    header = body[body.index(") (") + 3:body.index(");")]
    names = set(re.findall(r"[A-Za-z_]\w*", header))
    ports = [(m.group(1), m.group(2) or "", m.group(3)) for m in PORT.finditer(body)
             if m.group(3) in names]
    params = [kv.split("=") for kv in REDUCED.split(",")]
    lines = ["module wtn_equiv_miter #(" +
             ", ".join(f"parameter {k} = {v}" for k, v in params) + ") ("]
    lines.append(",\n".join(f"    {n}" for d, _, n in ports if d == "input"))
    lines.append(");")
    lines.append('  `include "wtn_defs.vh"')
    lines += [m.group(0) for m in re.finditer(r"^\s*localparam[^;]*;", body, re.M)]
    lines += [f"  input {w} {n};" for d, w, n in ports if d == "input"]
    overrides = ", ".join(f".{k}({k})" for k, _ in params)
    for side, module in (("a", unit), ("b", unit + "_mutant")):
        lines += [f"  wire {w} {side}_{n};" for d, w, n in ports if d == "output"]
        connections = ",\n".join(
            f"      .{n}({n if d == 'input' else side + '_' + n})" for d, _, n in ports)
        lines.append(f"  {module} #({overrides}) u_{side} (\n{connections}\n  );")
    lines += ["  reg started = 1'b0;",
              "  always @(posedge clk) started <= 1'b1;",
              "  always @(*) if (!started) assume (!rst_n);",
              "  always @(posedge clk) begin",
              "    if (started && rst_n) begin"]
    lines += [f"      assert (a_{n} == b_{n});" for d, _, n in ports if d == "output"]
    lines += ["    end", "  end", "endmodule"]
    return "\n".join(lines) + "\n"


def main():
    copy, unit, file = Path(sys.argv[1]).resolve(), sys.argv[2], sys.argv[3]
    root = Path.cwd()
    work = copy / "equiv"
    work.mkdir(exist_ok=True)

    original = (root / file).read_text()
    body = original[original.index(f"module {unit} "):]
    mutated = (copy / file).read_text().replace(f"module {unit} #(", f"module {unit}_mutant #(", 1)
    (work / "mutant.v").write_text(mutated)
    (work / "miter.sv").write_text(miter(unit, body))

    sources = [str(root / f) for f in (root / "rtl/wtn.f").read_text().split()
               if f.endswith(".v")]
    script = "\n".join([
        "[options]", "mode prove", "", "[engines]", "abc pdr", "", "[script]",
        f"read_slang -I {root / 'rtl'} " + " ".join(sources) +
        " mutant.v miter.sv --top wtn_equiv_miter",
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
