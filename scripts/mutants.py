#!/usr/bin/env python3
"""Run the mutant table against each row's test on a patched copy of rtl/."""

import concurrent.futures
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path.cwd()
TABLE = ROOT / "mutants/table.tsv"
CI_UNITS = ROOT / "mutants/ci_units.txt"
WAIVERS = ROOT / "mutants/waivers.tsv"
EQUIVALENT = ROOT / "mutants/equivalent.tsv"
WORK = ROOT / "build/mutants"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
MAX_WAIVERS = 2


def data_lines(path):
    if not path.exists():
        return []
    lines = []
    for text in path.read_text().splitlines():
        if text.strip() and not text.lstrip().startswith("#"):
            lines.append(text)
    return lines


def read_table():
    rows = []
    for text in data_lines(TABLE):
        fields = text.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: malformed row in {TABLE}: {text!r}")
        row = dict(zip(COLUMNS, fields))
        row["line"] = int(row["line"])
        rows.append(row)
    return rows


EQUIVALENT_IDS = set()


def read_waivers(path=WAIVERS):
    waivers = {}
    for text in data_lines(path):
        fields = text.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != 2 or not fields[1].strip():
            sys.exit(f"mutants: a waiver needs an id and a reason: {text!r}")
        waivers[fields[0]] = fields[1]
    return waivers


def make_copy(name):
    copy = WORK / name
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    for shared in ("dv", "scripts"):
        (copy / shared).symlink_to(ROOT / shared)
    return copy


def apply_mutant(copy, row):
    path = copy / row["file"]
    if not path.exists():
        return f"{row['file']} does not exist"
    lines = path.read_text().split("\n")
    index = row["line"] - 1
    if index < 0 or index >= len(lines):
        return f"line {row['line']} is past the end of {row['file']}"
    count = lines[index].count(row["old"])
    if count != 1:
        return f"old text found {count} times on line {row['line']}"
    lines[index] = lines[index].replace(row["old"], row["new"])
    path.write_text("\n".join(lines))
    return None


def run_test(copy, test):
    """Run one test with the ordinary runner; return (kind, detail)."""
    result = copy / "build/test" / f"{test}.result"
    if result.exists():
        result.unlink()
    subprocess.run(
        ["make", "--no-print-directory", "-C", str(copy), "-f", str(ROOT / "Makefile"),
         f"build/test/{test}.result", "BUILD_JOBS=2"],
        stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, stdin=subprocess.DEVNULL)
    if not result.exists():
        return "error", "runner wrote no result"
    status, kind, detail = result.read_text().rstrip("\n").split("\t", 2)
    detail = detail.replace("see build/", f"see {copy.relative_to(ROOT)}/build/")
    return kind, detail


def run_mutant(row):
    copy = make_copy(row["id"])
    problem = apply_mutant(copy, row)
    if problem:
        return row["id"], "error", problem
    kind, detail = run_test(copy, row["test"])
    if kind == "pass" and row["id"] in EQUIVALENT_IDS:
        proof = subprocess.run(
            [sys.executable, str(ROOT / "scripts/mutant_equiv.py"), str(copy), row["unit"],
             row["file"]], cwd=ROOT, capture_output=True, text=True)
        if proof.returncode == 0:
            return row["id"], "equivalent", proof.stdout.strip()
        return row["id"], "survived", "equivalence proof failed: " + proof.stdout.strip()
    if kind == "pass":
        return row["id"], "survived", detail
    if kind == "checks":
        return row["id"], "killed", detail
    return row["id"], "error", detail


def main():
    rows = read_table()
    waivers = read_waivers()
    EQUIVALENT_IDS.update(read_waivers(EQUIVALENT))
    units = set()
    for text in data_lines(CI_UNITS):
        units.update(text.split())

    if len(waivers) > MAX_WAIVERS:
        print(f"FAIL  mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
        return 1
    unknown = sorted(set(waivers) - {row["id"] for row in rows})
    if unknown:
        print(f"FAIL  mutants: waivers name rows not in the table: {' '.join(unknown)}")
        return 1

    selected = [row for row in rows if row["unit"] in units]
    if not units:
        print("mutants: no units listed in mutants/ci_units.txt yet, nothing to run")
        return 0
    if not selected:
        print("FAIL  mutants: the listed units have no rows in mutants/table.tsv")
        return 1

    WORK.mkdir(parents=True, exist_ok=True)
    workers = max(1, (os.cpu_count() or 2) // 2)
    tests = sorted({row["test"] for row in selected})

    # Each test must pass on the unchanged design, or its kills mean nothing
    baseline_copy = make_copy("baseline")
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        results = pool.map(lambda test: run_test(baseline_copy, test), tests)
        baseline = dict(zip(tests, results))
    broken = {test for test, (kind, _) in baseline.items() if kind != "pass"}
    for test in sorted(broken):
        print(f"FAIL  mutants: {test} fails without a mutant: {baseline[test][1]}")

    runnable = [row for row in selected if row["test"] not in broken]
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        outcomes = {ident: (outcome, detail)
                    for ident, outcome, detail in pool.map(run_mutant, runnable)}
    for row in selected:
        if row["test"] in broken:
            outcomes[row["id"]] = ("error", f"{row['test']} fails without a mutant")

    # Summary
    print(f"{'id':<6} {'unit':<18} {'kind':<8} {'test':<18} {'outcome':<9} detail")
    counts = {"killed": 0, "survived": 0, "equivalent": 0, "waived": 0, "error": 0}
    for row in selected:
        outcome, detail = outcomes[row["id"]]
        if outcome == "survived" and row["id"] in waivers:
            outcome, detail = "waived", waivers[row["id"]]
        counts[outcome] += 1
        print(f"{row['id']:<6} {row['unit']:<18} {row['kind']:<8} {row['test']:<18} "
              f"{outcome:<9} {detail}")
    print(f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['equivalent']} proved equivalent, {counts['waived']} waived, "
          f"{counts['error']} errors "
          f"of {len(selected)} rows")
    return 0 if counts["survived"] == 0 and counts["error"] == 0 and not broken else 1


if __name__ == "__main__":
    sys.exit(main())
