#!/usr/bin/env python3
"""Count lint messages per source file and rule, for the make lint report."""

import collections
import re
import sys

counts = collections.Counter()
for path in sys.argv[1:]:
    current = None
    for line in open(path, errors="replace"):
        verilator = re.match(r"%(Warning|Error)(-\w+)?: ([^:\s]+):\d+", line)
        slang = re.match(r"([^:\s]+):\d+:\d+: (warning|error): .*?(\[-W([\w-]+)\])?$", line)
        included = re.search(r"In file included from '([^']+)'", line)
        if verilator:
            if current:
                counts[current] += 1
            rule = verilator.group(2)[1:] if verilator.group(2) else verilator.group(1)
            current = (verilator.group(3), rule)
        elif included and current and current[0].endswith(".vh"):
            # Header messages belong to the module that includes the header
            current = (f"{included.group(1)} via {current[0]}", current[1])
        elif slang:
            counts[(slang.group(1), slang.group(4) or slang.group(2))] += 1
    if current:
        counts[current] += 1

for (source, rule), count in sorted(counts.items()):
    print(f"{count:5d}  {rule:22s} {source}")
