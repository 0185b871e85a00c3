#!/usr/bin/env python3
"""Run the mutant table against each row's test on a patched copy of rtl/."""

import concurrent.futures
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path.cwd()
TABLE = ROOT / "mutants/table.tsv"
CI_UNITS = ROOT / "mutants/ci_units.txt"
CI_ROWS = ROOT / "mutants/ci_rows.txt"
WAIVERS = ROOT / "mutants/waivers.tsv"
EQUIVALENT = ROOT / "mutants/equivalent.tsv"
# Copies go under the caller's BUILD_DIR, so runs in other folders never meet
WORK = ROOT / (os.environ.get("BUILD_DIR") or "build") / "mutants"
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


# Rows proved equivalent: id to the wrapper options of the third column, if any
EQUIVALENT_IDS = {}


def read_equivalent(path=EQUIVALENT):
    rows = {}
    for text in data_lines(path):
        fields = text.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) not in (2, 3) or not fields[1].strip():
            sys.exit(f"mutants: an equivalent row needs an id and a reason: {text!r}")
        rows[fields[0]] = fields[2].split() if len(fields) == 3 else []
    return rows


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
    for shared in ("dv", "scripts", "sw"):
        if (ROOT / shared).exists():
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


def timed(command, **options):
    """Run a command; return its exit code, CPU seconds (children included) and wall
    seconds."""
    start = time.monotonic()
    process = subprocess.Popen(command, **options)
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return (process.returncode, usage.ru_utime + usage.ru_stime,
            time.monotonic() - start)


# MUTANT_COVERAGE=1 builds the copies as make test COVERAGE=1 builds the
# tests. CI sets it with MUTANT_PASSED_IN, so the baselines and the mutants run
# the same build, and the compiler cache of the test run serves the copies. The
# instrumentation only counts, so it cannot change a test's verdict.
COVERAGE = os.environ.get("MUTANT_COVERAGE", "0") == "1"
COPY_TEST_OUT = "build/coverage/test" if COVERAGE else "build/test"


def copy_make(copy, *arguments):
    """make in a copy with its own build/ folder. The caller's MAKEFLAGS would
    carry its BUILD_DIR and COVERAGE into the copy, so they are dropped."""
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    command = ["make", "--no-print-directory", "-C", str(copy), "-f", str(ROOT / "Makefile"),
               "BUILD_DIR=build", f"COVERAGE={int(COVERAGE)}", *arguments]
    return command, environment


# One run identity for every test of this run, so the baselines that share a
# build (the top-level tests) build it once
RUN_ID = str(time.time_ns())


def run_test(copy, test):
    """Run one test with the ordinary runner; return (kind, detail, CPU, wall)."""
    result = copy / COPY_TEST_OUT / f"{test}.result"
    if result.exists():
        result.unlink()
    command, environment = copy_make(copy, f"{COPY_TEST_OUT}/{test}.result", "BUILD_JOBS=2",
                                     f"TEST_RUN_ID={RUN_ID}")
    _, cpu, wall = timed(command, env=environment, stdout=subprocess.DEVNULL,
                         stderr=subprocess.DEVNULL, stdin=subprocess.DEVNULL)
    if not result.exists():
        return "error", "runner wrote no result", cpu, wall
    status, kind, detail = result.read_text().rstrip("\n").split("\t", 2)
    detail = detail.replace("see build/", f"see {os.path.relpath(copy, ROOT)}/build/")
    # The logs stay for the report; the copy's build folders would hold
    # several GB over a run
    for entry in (copy / COPY_TEST_OUT).iterdir():
        if entry.is_dir():
            shutil.rmtree(entry, ignore_errors=True)
    return kind, detail, cpu, wall


def test_harness(copy, test):
    """Top, sources and flags of a registered test, as the Makefile sets them."""
    show = "show-test-%: ; @printf '%s\\n' '$($*_TOP)' '$($*_SRCS)' '$($*_FLAGS)'"
    command, environment = copy_make(copy, "--eval", show, f"show-test-{test}")
    output = subprocess.run(command, env=environment, capture_output=True, text=True,
                            stdin=subprocess.DEVNULL).stdout.split("\n")
    return output[0], output[1].split(), output[2].split()


def check_mutant(row):
    """Apply one row to a copy and elaborate its test's harness, without running."""
    copy = make_copy(row["id"])
    problem = apply_mutant(copy, row)
    if problem:
        return row["id"], "error", problem, 0.0, 0.0
    top, sources, flags = test_harness(copy, row["test"])
    if not top or not sources:
        return row["id"], "error", f"no test named {row['test']}", 0.0, 0.0
    options = ["-Irtl"] + (["-Idv/include"] if (ROOT / "dv/include").is_dir() else [])
    options += [flag for flag in flags if flag[:2] in ("-G", "-D")]
    log = copy / "check.log"
    with log.open("w") as output:
        code, cpu, wall = timed(["slang", *options, "--top", top, *sources], cwd=copy,
                                stdout=output, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL)
    if code != 0:
        return row["id"], "error", f"does not build, see {os.path.relpath(log, ROOT)}", cpu, wall
    return row["id"], "builds", f"{row['old']} to {row['new']} applies", cpu, wall


def run_mutant(row):
    copy = make_copy(row["id"])
    problem = apply_mutant(copy, row)
    if problem:
        return row["id"], "error", problem, 0.0, 0.0
    kind, detail, cpu, wall = run_test(copy, row["test"])
    if kind == "pass" and row["id"] in EQUIVALENT_IDS:
        start = time.monotonic()
        with (copy / "equiv.out").open("w+") as output:
            code, proof_cpu, _ = timed(
                [sys.executable, str(ROOT / "scripts/mutant_equiv.py"), str(copy),
                 row["unit"], row["file"], *EQUIVALENT_IDS[row["id"]]],
                cwd=ROOT, stdout=output, stderr=subprocess.STDOUT, text=True)
            output.seek(0)
            verdict = output.read().strip()
        cpu += proof_cpu
        wall += time.monotonic() - start
        if code == 0:
            return row["id"], "equivalent", verdict, cpu, wall
        return row["id"], "survived", "equivalence proof failed: " + verdict, cpu, wall
    if kind == "pass":
        return row["id"], "survived", detail, cpu, wall
    if kind == "checks":
        return row["id"], "killed", detail, cpu, wall
    return row["id"], "error", detail, cpu, wall


def start_order(row):
    """Rows on the long top-level builds start first, then the engines rows, so
    that a run does not end on a few long builds with the other workers idle."""
    test = row["test"]
    if test.startswith("top_"):
        return 0 if not test.endswith("_reduced") else 1
    return 2 if test.startswith("engines") else 3


def select_rows(rows):
    """Rows named by MUTANT_IDS (or all), else those in mutants/ci_rows.txt, else
    those of the units in mutants/ci_units.txt; the source is returned for the log."""
    wanted = os.environ.get("MUTANT_IDS", "").replace(",", " ").split()
    if wanted == ["all"]:
        return rows, "every row"
    if wanted:
        unknown = sorted(set(wanted) - {row["id"] for row in rows})
        if unknown:
            sys.exit(f"mutants: MUTANT_IDS names rows not in the table: {' '.join(unknown)}")
        return [row for row in rows if row["id"] in wanted], "MUTANT_IDS"
    listed = set()
    for text in data_lines(CI_ROWS):
        listed.update(text.split())
    if listed:
        unknown = sorted(listed - {row["id"] for row in rows})
        if unknown:
            sys.exit(f"mutants: {CI_ROWS.name} names rows not in the table: "
                     f"{' '.join(unknown)}")
        return [row for row in rows if row["id"] in listed], CI_ROWS.name
    units = set()
    for text in data_lines(CI_UNITS):
        units.update(text.split())
    return [row for row in rows if row["unit"] in units], CI_UNITS.name


def main():
    rows = read_table()
    waivers = read_waivers()
    EQUIVALENT_IDS.update(read_equivalent())
    if len(waivers) > MAX_WAIVERS:
        print(f"FAIL  mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
        return 1
    unknown = sorted(set(waivers) - {row["id"] for row in rows})
    if unknown:
        print(f"FAIL  mutants: waivers name rows not in the table: {' '.join(unknown)}")
        return 1

    selected, source = select_rows(rows)
    if not selected:
        reason = f"{TABLE.name} has no rows" if not rows else f"{source} selects no row"
        print(f"FAIL  mutants: {reason}, so nothing was run")
        return 1

    WORK.mkdir(parents=True, exist_ok=True)
    workers = int(os.environ.get("MUTANT_JOBS", 0)) or max(1, (os.cpu_count() or 2) // 2)
    print(f"mutants: {len(selected)} rows from {source}, {workers} at a time"
          f"{', built for coverage' if COVERAGE else ''}", flush=True)

    # Apply and elaborate only, to see that rows build before they join the table
    if "--check" in sys.argv[1:]:
        with concurrent.futures.ThreadPoolExecutor(workers) as pool:
            checks = list(pool.map(check_mutant, selected))
        for ident, outcome, detail, _, _ in checks:
            print(f"{ident:<6} {outcome:<7} {detail}")
        return 0 if all(outcome == "builds" for _, outcome, _, _, _ in checks) else 1

    # Each test must also pass on the unchanged design, or its kills mean
    # nothing. The baselines go first in the same pool, so it never idles.
    # MUTANT_BASELINE=0 skips them for a hand run just after the same tests
    # passed on the same sources; CI always runs them.
    tests = sorted({row["test"] for row in selected})
    if os.environ.get("MUTANT_BASELINE", "1") == "0" and os.environ.get("CI") != "true":
        print("mutants: baselines not run (MUTANT_BASELINE=0)")
        tests = []

    # A test that passed in make test of this same tree needs no baseline of
    # its own: MUTANT_PASSED_IN names that run's result folder, and a result
    # counts only if it is PASS and newer than every file under rtl/ and dv/
    passed_in = os.environ.get("MUTANT_PASSED_IN", "")
    if passed_in:
        newest = max(path.stat().st_mtime for folder in ("rtl", "dv")
                     for path in (ROOT / folder).rglob("*") if path.is_file())
        for test in list(tests):
            result = ROOT / passed_in / f"{test}.result"
            if (result.exists() and result.stat().st_mtime > newest
                    and result.read_text().split("\t", 1)[0] == "PASS"):
                print(f"mutants: baseline {test:<22} passed in {passed_in}")
                tests.remove(test)
    # Most of a copy's C++ is the same for every row of a test, so one build of
    # each test goes first: its baseline, or else its first row. The other rows
    # of that test start once it is done and take the unchanged files from the
    # compiler cache. Started together, they would all compile from nothing.
    baseline_copy = make_copy("baseline") if tests else None
    followers = {}
    leads = []
    for row in sorted(selected, key=start_order):
        if row["test"] in tests or row["test"] in followers:
            followers.setdefault(row["test"], []).append(row)
        else:
            followers[row["test"]] = []
            leads.append(row)
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        jobs = {pool.submit(run_test, baseline_copy, test): ("baseline", test) for test in tests}
        jobs.update({pool.submit(run_mutant, row): ("row", row["test"]) for row in leads})
        baseline = {}
        outcomes = {}
        while jobs:
            done, _ = concurrent.futures.wait(jobs, return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                kind, test = jobs.pop(job)
                for row in followers.pop(test, []):
                    jobs[pool.submit(run_mutant, row)] = ("row", test)
                if kind == "baseline":
                    baseline[test] = job.result()
                    continue
                ident, outcome, detail, cpu, wall = job.result()
                outcomes[ident] = (outcome, detail, cpu, wall)
                print(f"mutants: {ident:<6} {outcome:<10} {cpu:6.0f} s CPU {wall:6.0f} s wall",
                      flush=True)
    broken = {test for test, (kind, *_) in baseline.items() if kind != "pass"}
    for test in sorted(broken):
        print(f"FAIL  mutants: {test} fails without a mutant: {baseline[test][1]}")
    for test in tests:
        print(f"mutants: baseline {test:<22} {baseline[test][2]:7.0f} s CPU "
              f"{baseline[test][3]:6.0f} s wall")
    for row in selected:
        if row["test"] in broken:
            outcome, detail, cpu, wall = outcomes[row["id"]]
            outcomes[row["id"]] = ("error", f"{row['test']} fails without a mutant", cpu, wall)

    # Summary
    print(f"{'id':<6} {'unit':<18} {'kind':<8} {'test':<18} {'outcome':<10} "
          f"{'CPU s':>6} {'wall s':>6}  detail")
    counts = {"killed": 0, "survived": 0, "equivalent": 0, "waived": 0, "error": 0}
    total_cpu = sum(result[2] for result in baseline.values())
    for row in selected:
        outcome, detail, cpu, wall = outcomes[row["id"]]
        if outcome == "survived" and row["id"] in waivers:
            outcome, detail = "waived", waivers[row["id"]]
        counts[outcome] += 1
        total_cpu += cpu
        print(f"{row['id']:<6} {row['unit']:<18} {row['kind']:<8} {row['test']:<18} "
              f"{outcome:<10} {cpu:6.0f} {wall:6.0f}  {detail}")
    print(f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['equivalent']} proved equivalent, {counts['waived']} waived, "
          f"{counts['error']} errors "
          f"of {len(selected)} rows, {total_cpu / 60:.1f} CPU minutes with the baselines")
    return 0 if counts["survived"] == 0 and counts["error"] == 0 and not broken else 1


if __name__ == "__main__":
    sys.exit(main())
