#!/usr/bin/env python3
"""Merge the data of make test COVERAGE=1 and report coverage of rtl/ and the cover points."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
EXCLUSIONS = "dv/coverage/exclusions.txt"
DESIGN_DIR = "rtl/"

# Verilator marks every arm of an if, a case item and a ?: operand as a
# branch point, some under the line type and some under the branch type
ARM_KINDS = {"if", "elsif", "else", "case"}


class Report:
    def __init__(self):
        self.lines = []
        self.errors = []

    def out(self, text=""):
        self.lines.append(text)
        print(text)

    def fail(self, text):
        self.errors.append(text)
        self.out("FAIL  " + text)


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--tests", required=True)
    return parser.parse_args()


def known_issues():
    return set(os.environ.get("KNOWN_ISSUES", "").split())


def parse_lines(field, fallback):
    if not field:
        return [fallback]
    numbers = []
    for part in field.split(","):
        if "-" in part:
            first, last = part.split("-")
            numbers.extend(range(int(first), int(last) + 1))
        else:
            numbers.append(int(part))
    return numbers


def read_points(path, report):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                report.fail(f"{path}:{number}: unparsed line: {text[:80]!r}")
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_exclusions(report):
    exclusions = []
    if not os.path.exists(EXCLUSIONS):
        report.fail(f"{EXCLUSIONS} is missing")
        return exclusions
    with open(EXCLUSIONS) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            # A file that has no points at all is listed with "none"
            if len(parts) == 3 and parts[1] == "none":
                exclusions.append(
                    {"where": f"{EXCLUSIONS}:{number}", "file": parts[0], "first": None,
                     "last": None, "reason": parts[2], "matched": 0})
                continue
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", parts[1]) if len(parts) > 1 else None
            if len(parts) < 3 or not match:
                report.fail(f"{EXCLUSIONS}:{number}: expected file, line, range or none, reason")
                continue
            first = int(match.group(1))
            last = int(match.group(2) or first)
            exclusions.append(
                {"where": f"{EXCLUSIONS}:{number}", "file": parts[0], "first": first,
                 "last": last, "reason": parts[2], "matched": 0})
    return exclusions


def excluded(exclusions, path, numbers):
    for exclusion in exclusions:
        if exclusion["file"] == path and exclusion["first"] is not None and all(
                exclusion["first"] <= number <= exclusion["last"] for number in numbers):
            exclusion["matched"] += 1
            return True
    return False


def source_text(cache, path, number):
    if path not in cache:
        try:
            with open(path, encoding="utf-8", errors="replace") as handle:
                cache[path] = handle.read().splitlines()
        except OSError:
            cache[path] = []
    text = cache[path]
    return text[number - 1].strip() if 0 < number <= len(text) else "(no such line)"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    if not total:
        return f"{'-':>17}"
    return f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}%"


def main():
    args = parse_args()
    report = Report()
    tests = args.tests.split()
    test_dir = os.path.join(args.dir, "test")
    merged = os.path.join(args.dir, "merged.dat")
    listed = known_issues()

    # Data files, one per test run
    data_files = []
    left_out = []
    for name in tests:
        data = os.path.join(test_dir, name + ".dat")
        result = os.path.join(test_dir, name + ".result")
        status = ""
        if os.path.exists(result):
            with open(result) as handle:
                status = handle.read().split("\t")[0]
        if os.path.exists(data):
            data_files.append(data)
        elif status == "FAIL" and name in listed:
            left_out.append(name)
        else:
            report.fail(f"no coverage data from {name} ({status or 'no result'})")
    if not tests:
        report.fail("no tests selected")
    if not data_files:
        report.fail("no coverage data to merge")
        return finish(report, args.dir)

    # verilator_coverage skips lines it cannot read, so every input is read here first
    for data in data_files:
        read_points(data, report)

    # Merge
    tool = shutil.which("verilator_coverage")
    if tool is None:
        report.fail("verilator_coverage is not on PATH")
        return finish(report, args.dir)
    if os.path.exists(merged):
        os.remove(merged)
    run = subprocess.run([tool, "--write", merged] + data_files,
                         capture_output=True, text=True, check=False)
    if run.returncode != 0 or not os.path.exists(merged):
        report.fail(f"verilator_coverage --write failed: {run.stderr.strip()[:400]}")
        return finish(report, args.dir)

    points = read_points(merged, report)
    exclusions = read_exclusions(report)

    # Fold instances and configurations onto the source
    line_counts = defaultdict(lambda: defaultdict(int))
    branch_counts = defaultdict(lambda: defaultdict(int))
    branch_lines = {}
    cover_counts = defaultdict(int)
    ignored_bins = defaultdict(int)
    illegal_bins = defaultdict(int)
    for point in points:
        kind = point.get("t", "")
        path = point.get("f", "")
        line = int(point.get("l", "0"))
        column = point.get("n", "")
        count = point["count"]
        if kind == "user":
            key = (path, line, point.get("o", ""))
            cover_counts[key] += count
            continue
        if kind == "covergroup":
            key = (path, line, point.get("h", ""))
            bin_type = point.get("bin_type", "")
            if bin_type == "ignore":
                ignored_bins[key] += count
            elif bin_type == "illegal":
                illegal_bins[key] += count
            else:
                cover_counts[key] += count
            continue
        if not path.startswith(DESIGN_DIR):
            continue
        if kind not in ("line", "branch"):
            report.fail(f"{path}:{line}: point of unexpected type {kind!r}")
            continue
        numbers = parse_lines(point.get("S", ""), line)
        for number in numbers:
            line_counts[path][number] += count
        kind_of_arm = point.get("o", "")
        if kind == "branch" or kind_of_arm in ARM_KINDS:
            key = (line, column, kind_of_arm)
            branch_counts[path][key] += count
            branch_lines[(path, key)] = numbers

    # Per unit
    cache = {}
    units = sorted(set(line_counts) | set(branch_counts))
    design_files = sorted(
        os.path.join(DESIGN_DIR, name) for name in os.listdir(DESIGN_DIR) if name.endswith(".v"))
    unreached = []
    reached_excluded = []
    totals = [0, 0, 0, 0]
    report.out(f"Coverage of {DESIGN_DIR} merged over {len(data_files)} test runs")
    report.out()
    report.out(f"{'unit':<22} {'lines':>17}  {'branches':>17}")
    for path in units:
        line_hit = line_total = branch_hit = branch_total = 0
        for number, count in sorted(line_counts[path].items()):
            if excluded(exclusions, path, [number]):
                if count:
                    reached_excluded.append((path, number, "line"))
                continue
            line_total += 1
            if count:
                line_hit += 1
            else:
                unreached.append((path, number, "line"))
        for key, count in sorted(branch_counts[path].items()):
            if excluded(exclusions, path, branch_lines[(path, key)]):
                if count:
                    reached_excluded.append((path, key[0], key[2]))
                continue
            branch_total += 1
            if count:
                branch_hit += 1
            else:
                unreached.append((path, branch_lines[(path, key)][0], key[2]))
        totals = [a + b for a, b in zip(totals, [line_hit, line_total, branch_hit, branch_total])]
        report.out(f"{os.path.basename(path):<22} {figure(line_hit, line_total)}  "
                   f"{figure(branch_hit, branch_total)}")
    without_points = {exclusion["file"]: exclusion for exclusion in exclusions
                      if exclusion["first"] is None}
    for path in design_files:
        if path in units:
            continue
        report.out(f"{os.path.basename(path):<22} {'no points':>17}")
        if path in without_points:
            without_points[path]["matched"] += 1
        else:
            report.fail(f"{path} has no line or branch points and no exclusion")
    line_figure = percent(totals[0], totals[1])
    branch_figure = percent(totals[2], totals[3])
    report.out(f"{'total':<22} {figure(totals[0], totals[1])}  {figure(totals[2], totals[3])}")

    # Unreached
    report.out()
    report.out(f"Unreached lines and branches, not excluded: {len(unreached)}")
    for path, number, kind in unreached:
        label = "line" if kind == "line" else f"branch ({kind})"
        report.out(f"  {path}:{number}  {label:<18} {source_text(cache, path, number)}")
    if reached_excluded:
        report.out()
        report.out("Excluded but reached, so the exclusion is wrong or has moved off its line:")
        for path, number, kind in reached_excluded:
            report.out(f"  {path}:{number}  {kind:<12} {source_text(cache, path, number)}")
        report.fail(f"{len(reached_excluded)} excluded lines or branches were reached")

    # Exclusions
    report.out()
    report.out(f"Exclusions ({EXCLUSIONS}): {len(exclusions)}")
    for exclusion in exclusions:
        if exclusion["first"] is None:
            report.out(f"  {exclusion['file']}:none  {exclusion['reason']}")
            if not exclusion["matched"]:
                report.fail(f"{exclusion['where']}: {exclusion['file']} is not a file of "
                            f"{DESIGN_DIR} without points")
            continue
        span = f"{exclusion['first']}" if exclusion["first"] == exclusion["last"] else \
            f"{exclusion['first']}-{exclusion['last']}"
        report.out(f"  {exclusion['file']}:{span}  {exclusion['matched']} points  "
                   f"{exclusion['reason']}")
        if not exclusion["matched"]:
            report.fail(f"{exclusion['where']}: exclusion matches no point")

    # Cover points
    report.out()
    missed = [key for key, count in cover_counts.items() if count == 0]
    report.out(f"Cover points: {len(cover_counts) - len(missed)} of {len(cover_counts)} hit")
    for key in sorted(cover_counts):
        path, line, name = key
        report.out(f"  {cover_counts[key]:>10}  {path}:{line}  {name or '(unnamed)'}")
    for key in sorted(ignored_bins):
        report.out(f"  {'ignored':>10}  {key[0]}:{key[1]}  {key[2]}")
    for key, count in sorted(illegal_bins.items()):
        report.out(f"  {'illegal':>10}  {key[0]}:{key[1]}  {key[2]}  hit {count}")
        if count:
            report.fail(f"illegal bin {key[2]} hit {count} times")
    if not cover_counts:
        report.fail("no cover points in the merged data")
    for path, line, name in sorted(missed):
        report.fail(f"cover point never hit: {path}:{line} {name}")

    # Verdict
    report.out()
    for name in left_out:
        report.out(f"Left out: {name} failed as a known issue and wrote no coverage data")
    if not totals[1]:
        report.fail(f"no line points of {DESIGN_DIR} counted, so line coverage was not measured")
    elif line_figure < LINE_TARGET:
        report.fail(f"line coverage {line_figure:.1f}% is below {LINE_TARGET:.0f}%")
    if not totals[3]:
        report.fail(f"no branch points of {DESIGN_DIR} counted, so branch coverage was not "
                    f"measured")
    elif branch_figure < BRANCH_TARGET:
        report.fail(f"branch coverage {branch_figure:.1f}% is below {BRANCH_TARGET:.0f}%")
    report.out(f"lines {line_figure:.1f}% (target {LINE_TARGET:.0f}%), branches "
               f"{branch_figure:.1f}% (target {BRANCH_TARGET:.0f}%), cover points "
               f"{len(cover_counts) - len(missed)} of {len(cover_counts)} hit")
    return finish(report, args.dir)


def finish(report, directory):
    verdict = "FAIL" if report.errors else "PASS"
    report.out(f"coverage {verdict}")
    os.makedirs(directory, exist_ok=True)
    with open(os.path.join(directory, "report.txt"), "w") as handle:
        handle.write("\n".join(report.lines) + "\n")
    return 1 if report.errors else 0


if __name__ == "__main__":
    sys.exit(main())
