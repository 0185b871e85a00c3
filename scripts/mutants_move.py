#!/usr/bin/env python3
"""Move the line numbers of mutant rows after an edit of rtl/.

Each row's file is compared with its version at a git revision (default HEAD).
A row whose line survived the edit unchanged moves with it. A row whose line
was edited, or whose old text is no longer found exactly once on its new line,
is listed and left as it is, to be drawn again or moved by hand.

    scripts/mutants_move.py [--base REV] [--write]
"""

import argparse
import difflib
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants/table.tsv"


def old_lines(base, name):
    text = subprocess.run(["git", "show", f"{base}:{name}"], cwd=ROOT, check=True,
                          capture_output=True, text=True).stdout
    return text.split("\n")


def line_map(before, after):
    mapping = {}
    matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
    for block in matcher.get_matching_blocks():
        for offset in range(block.size):
            mapping[block.a + offset + 1] = block.b + offset + 1
    return mapping


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--base", default="HEAD")
    parser.add_argument("--write", action="store_true")
    args = parser.parse_args()

    text = TABLE.read_text().split("\n")
    maps = {}
    moved = 0
    stuck = []
    for number, row_text in enumerate(text):
        fields = row_text.split("\t")
        if row_text.startswith("#") or len(fields) != 8 or fields[0] == "id":
            continue
        name, line, old = fields[2], int(fields[3]), fields[5]
        if name not in maps:
            after = (ROOT / name).read_text().split("\n")
            maps[name] = (line_map(old_lines(args.base, name), after), after)
        mapping, after = maps[name]
        target = mapping.get(line)
        if target is None or after[target - 1].count(old) != 1:
            stuck.append(f"{fields[0]} {name}:{line} {old!r}")
            continue
        if target != line:
            fields[3] = str(target)
            text[number] = "\t".join(fields)
            moved += 1

    for entry in stuck:
        print(f"mutants_move: not moved, line edited: {entry}")
    print(f"mutants_move: {moved} rows moved, {len(stuck)} left for a new draw or a hand move")
    if args.write:
        TABLE.write_text("\n".join(text))
    return 1 if stuck else 0


if __name__ == "__main__":
    sys.exit(main())
