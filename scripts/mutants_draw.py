#!/usr/bin/env python3
"""Draw mutant lines with shuf and append them to mutants/table.tsv."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

TABLE = Path("mutants/table.tsv")
SEED = "witney-lpm-mutants"

# Unit (module file under rtl/) and the test that must catch its mutants.
# Shared helpers go with the unit whose own test drives them hardest. The RAM
# wrapper goes with its macro build, which runs the flop and the tiled shapes.
UNIT_TESTS = {
    "wtn_arb": "arb_reduced",
    "wtn_bank": "top_smoke_reduced",
    "wtn_cmd": "cmd",
    "wtn_cmp": "cmp_reduced",
    "wtn_cmp_bank": "cmp_reduced",
    "wtn_cmp_entry": "cmp_reduced",
    "wtn_csr": "csr",
    "wtn_csr_check": "csr",
    "wtn_del": "engines",
    "wtn_ecc": "ecc",
    "wtn_ecc_fault": "ecc",
    "wtn_ecc_queue": "ecc",
    "wtn_ecc_stuck": "ecc_stuck",
    "wtn_fifo": "cmd",
    "wtn_first_set": "ovf_reduced",
    "wtn_ins": "engines",
    "wtn_ins_class": "engines",
    "wtn_ins_pick": "engines",
    "wtn_ins_walk": "engines",
    "wtn_eng_seq": "engines",
    "wtn_key": "key",
    "wtn_len_pick": "cmp_reduced",
    "wtn_ovf": "ovf_reduced",
    "wtn_ovf_entry": "ovf_reduced",
    "wtn_ovf_level": "ovf_reduced",
    "wtn_popcount": "cmp_reduced",
    "wtn_ram_sp": "ram_tiled",
    "wtn_sched": "top_smoke_reduced",
    "wtn_secded_dec": "secded",
    "wtn_secded_enc": "secded",
    "wtn_skew": "key",
    "wtn_slot_pipe": "top_smoke_reduced",
    "wtn_top": "top_smoke_reduced",
    "wtn_acl_class": "acl_class",
    "wtn_acl_hash": "acl_hash",
    "wtn_acl_mask": "acl_key",
    "wtn_acl_match": "acl_rule",
    "wtn_acl_ovf": "acl_ovf",
    "wtn_acl_ovf_entry": "acl_ovf",
    "wtn_acl_pack": "acl_rule",
    "wtn_acl_range": "acl_key",
    "wtn_acl_unpack": "acl_rule",
    "wtn_cmp_acl": "acl_rule",
    "wtn_prefix_care": "acl_ovf",
    "wtn_prio_level": "acl_ovf",
    "wtn_prio_pick": "acl_ovf",
}

CONTROL_NAMES = re.compile(
    r"valid|ready|state|count|cnt|ptr|grant|busy|done|start|last|pending|full|"
    r"empty|req|gap|credit|enable|active|issue|take|stall|hold|head|tail|level|"
    r"step|phase|stage|mode|flag|"
    r"sel|(^|_)en(_|$)|(^|_)we(_|$)|(^|_)ok(_|$)")

TOKEN = re.compile(
    r"\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+|[A-Za-z_][\w$]*|\$\w+|"
    r"===|!==|==|!=|<=|>=|&&|\|\||<<<|>>>|<<|>>|~&|~\||~\^|\^~|\+:|-:|\S")

SKIP_FIRST = {
    "module", "endmodule", "parameter", "localparam", "input", "output", "inout",
    "wire", "reg", "integer", "genvar", "for", "function", "endfunction", "task",
    "endtask", "initial", "generate", "endgenerate",
}


KEYWORDS = SKIP_FIRST | {"if", "else", "begin", "end", "case", "casez", "endcase",
                         "assign", "default"}

SWAPS = {"==": "!=", "!=": "==", "&&": "||", "||": "&&", ">=": ">", ">": ">=", "<": "<="}


def tokens_of(code):
    return [(m.group(0), m.start(), m.end()) for m in TOKEN.finditer(code)]


def is_operand(token):
    return bool(re.match(r"[\w$')\]}]", token[-1])) and token not in KEYWORDS


def prefix_end(tokens):
    """Index of the first token after any leading end, else, assign or if (...)."""
    index = 0
    while index < len(tokens) and tokens[index][0] in ("end", "else", "assign", "begin"):
        index += 1
    if index + 1 < len(tokens) and tokens[index][0] == "if" and tokens[index + 1][0] == "(":
        depth = 0
        for position in range(index + 1, len(tokens)):
            depth += tokens[position][0] == "("
            depth -= tokens[position][0] == ")"
            if depth == 0:
                return position + 1
        return len(tokens)
    return index


def statement_start(tokens):
    """Index of the assignment operator at the start of a statement, or None."""
    index = prefix_end(tokens)
    depth = 0
    for position in range(index, len(tokens)):
        text = tokens[position][0]
        if text in "([{":
            depth += 1
        elif text in ")]}":
            depth -= 1
        elif depth == 0 and text == ":":
            index = position + 1
        elif depth == 0 and text in ("=", "<="):
            return position if position > index else None
        elif depth == 0 and not (is_operand(text) or text in (",", ".")):
            return None
    return None


def faults_of(code):
    """Every (operator, start, end, replacement) that can change this line."""
    tokens = tokens_of(code)
    faults = []
    if not tokens:
        return faults
    assign_at = statement_start(tokens)
    condition_end = prefix_end(tokens)
    bracket = 0
    for position, (text, start, end) in enumerate(tokens):
        if text == "[":
            bracket += 1
        elif text == "]":
            bracket -= 1
        previous = tokens[position - 1][0] if position else ""
        binary = position > 0 and is_operand(previous)
        in_condition = position < condition_end
        after_assign = assign_at is not None and position > assign_at
        if text in SWAPS and (assign_at is None or after_assign or in_condition):
            faults.append((f"{text} to {SWAPS[text]}", start, end, SWAPS[text]))
        elif text == "<=" and (after_assign or in_condition):
            faults.append(("<= to <", start, end, "<"))
        elif text in ("&", "|") and binary:
            other = "|" if text == "&" else "&"
            faults.append((f"{text} to {other}", start, end, other))
        elif text in ("+", "-") and binary and bracket == 0:
            other = "-" if text == "+" else "+"
            faults.append((f"{text} to {other}", start, end, other))
        elif re.fullmatch(r"1'b[01]", text):
            flipped = "1'b1" if text.endswith("0") else "1'b0"
            faults.append(("constant bit flipped", start, end, flipped))

    # Inverted condition, when it closes on this line
    lead = 0
    while lead < len(tokens) and tokens[lead][0] in ("end", "else", "begin"):
        lead += 1
    if lead + 1 < len(tokens) and tokens[lead][0] == "if" and tokens[lead + 1][0] == "(":
        depth = 0
        for text, start, end in tokens[lead + 1:]:
            depth += text == "("
            depth -= text == ")"
            if depth == 0:
                open_at = tokens[lead + 1][1]
                inner = code[open_at + 1:start]
                faults.append(("condition inverted", open_at, end, f"(!({inner}))"))
                break

    # Right side complemented
    if assign_at is not None and tokens[-1][0] == ";":
        rhs_start = tokens[assign_at + 1][1] if assign_at + 1 < len(tokens) else None
        if rhs_start is not None and rhs_start < tokens[-1][1]:
            rhs = code[rhs_start:tokens[-1][1]].rstrip()
            faults.append(("right side complemented", rhs_start, rhs_start + len(rhs),
                           f"~({rhs})"))
    return faults


def unique_change(line, start, end, replacement):
    """Grow the changed text by whole tokens until it is unique on the line."""
    spans = [(m.start(), m.end()) for m in TOKEN.finditer(line)]
    left, right = start, end
    while line.count(line[left:right]) > 1:
        before = [s for s, e in spans if e <= left]
        after = [e for s, e in spans if s >= right]
        if not before and not after:
            return None
        left = before[-1] if before else left
        right = after[0] if after else right
    old = line[left:right]
    new = line[left:start] + replacement + line[end:right]
    return old, new


def candidates(path):
    """(line number, kind, faults) for every line a listed operator can change."""
    found = []
    in_block_comment = False
    skip_depth = 0
    always_depth = None
    in_function = False
    open_for = 0
    for number, raw in enumerate(path.read_text().split("\n"), start=1):
        line = raw
        if in_block_comment:
            if "*/" not in line:
                continue
            line = " " * (line.index("*/") + 2) + line[line.index("*/") + 2:]
            in_block_comment = False
        code = line.split("//")[0]
        if "/*" in code:
            in_block_comment = "*/" not in code[code.index("/*"):]
            code = code[:code.index("/*")]
        stripped = code.strip()

        # Simulation-only regions
        if stripped.startswith("`ifndef SYNTHESIS") or skip_depth and stripped.startswith("`if"):
            skip_depth += 1
            continue
        if skip_depth:
            if stripped.startswith("`endif"):
                skip_depth -= 1
            continue

        words = stripped.split()
        if not words:
            continue
        first = re.match(r"[A-Za-z_`$]\w*", stripped)
        first = first.group(0) if first else ""

        # Constant functions and loop headers only shape the logic
        if first == "function":
            in_function = True
        if in_function:
            in_function = first != "endfunction"
            continue
        if first == "for" or open_for:
            open_for += code.count("(") - code.count(")")
            continue

        # Always blocks
        if first == "always":
            always_depth = 0
        if always_depth is not None:
            always_depth += len(re.findall(r"\bbegin\b|\bcase\w*\b", code))
            always_depth -= len(re.findall(r"\bend\b|\bendcase\b", code))
        in_always = always_depth is not None
        if always_depth is not None and always_depth <= 0 and first != "always":
            always_depth = None

        if first in SKIP_FIRST or first.startswith("`") or first.startswith("$") or \
                first == "always":
            continue
        if not in_always and re.match(r"(end\s+)?(else\s+)?(if|case)\b", stripped):
            continue
        faults = faults_of(code)
        if not faults:
            continue

        tokens = tokens_of(code)
        assign_at = statement_start(tokens)
        target = ""
        if assign_at is not None:
            lhs = [t for t, _, _ in tokens[prefix_end(tokens):assign_at]
                   if re.match(r"[A-Za-z_]", t)]
            target = lhs[0] if lhs else ""
        leading = [text for text, _, _ in tokens[:3]]
        condition = assign_at is None and any(
            word in leading for word in ("if", "case", "casez"))
        control = (in_always and condition) or bool(CONTROL_NAMES.search(target))
        found.append((number, "control" if control else "data", faults))
    return found


def logic_lines(path):
    """Lines holding code, without blank lines and comments."""
    count = 0
    in_block_comment = False
    for line in path.read_text().split("\n"):
        if in_block_comment:
            if "*/" not in line:
                continue
            line = line[line.index("*/") + 2:]
            in_block_comment = False
        code = line.split("//")[0]
        if "/*" in code:
            in_block_comment = "*/" not in code[code.index("/*"):]
            code = code[:code.index("/*")]
        count += bool(code.strip())
    return count


def plan(units, rows, count, min_rows, min_lines, pools):
    """Rows per unit and kind for a draw of count lines.

    Every unit longer than min_lines first gets what it lacks of min_rows in the
    whole table. The rest goes one row at a time to the unit furthest below its
    share of the whole table by lines of logic. Half the rows are control.
    """
    size = {unit: logic_lines(Path(f"rtl/{unit}.v")) for unit in units}
    existing = {unit: sum(fields[1] == unit for fields in rows) for unit in units}
    available = {unit: len(pools[unit]["control"]) + len(pools[unit]["data"])
                 for unit in units}
    quota = {}
    for unit in units:
        long_file = len(Path(f"rtl/{unit}.v").read_text().splitlines()) > min_lines
        lacking = max(0, min_rows - existing[unit]) if long_file else 0
        quota[unit] = min(lacking, available[unit])
    if sum(quota.values()) > count:
        sys.exit(f"mutants_draw: {sum(quota.values())} rows are needed to give every "
                 f"unit of more than {min_lines} lines {min_rows} rows, but {count} drawn")

    total = len(rows) + count
    while sum(quota.values()) < count:
        open_units = [unit for unit in units if quota[unit] < available[unit]]
        if not open_units:
            break
        unit = max(open_units, key=lambda name: (
            total * size[name] / sum(size.values()) - existing[name] - quota[name],
            size[name], name))
        quota[unit] += 1

    # Control and data rows: half of each unit's rows, then the odd rows to
    # control in order of size until half the draw is control
    kinds = {}
    for unit in units:
        control = min(quota[unit] // 2, len(pools[unit]["control"]))
        data = min(quota[unit] - control, len(pools[unit]["data"]))
        control = quota[unit] - data
        kinds[unit] = {"control": control, "data": data}
    order = sorted(units, key=lambda name: (-size[name], name))
    for want, give in (("control", "data"), ("data", "control")):
        for unit in order:
            if sum(kinds[name]["control"] for name in units) == count // 2:
                break
            short = count // 2 - sum(kinds[name]["control"] for name in units)
            if (want == "control") != (short > 0):
                continue
            if kinds[unit][give] > 0 and kinds[unit][want] < len(pools[unit][want]) and \
                    kinds[unit][want] <= kinds[unit][give]:
                kinds[unit][want] += 1
                kinds[unit][give] -= 1
    return kinds, size, existing


def seeded_shuf(items, count, seed):
    """Pick count items with shuf, fed by a keyed stream so the draw repeats."""
    if count <= 0 or not items:
        return []
    command = (f"shuf -n {count} --random-source=<(openssl enc -aes-256-ctr "
               f"-pass pass:{seed} -nosalt </dev/zero 2>/dev/null)")
    result = subprocess.run(["bash", "-c", command], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def read_rows():
    rows = []
    if TABLE.exists():
        for text in TABLE.read_text().splitlines():
            fields = text.split("\t")
            if text.startswith("#") or fields[0] == "id" or len(fields) < 8:
                continue
            rows.append(fields)
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("count", type=int, help="number of lines to draw")
    parser.add_argument("--units", nargs="*", help="draw only from these units")
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--dry-run", action="store_true")
    parser.add_argument("--per-unit", action="store_true",
                        help="share the draw among the units by lines of logic, with at "
                             "least --min-rows rows in the table for every unit longer "
                             "than --min-lines lines")
    parser.add_argument("--min-rows", type=int, default=2)
    parser.add_argument("--min-lines", type=int, default=100)
    parser.add_argument("--exclude", nargs="*", default=[],
                        help="FILE:LINE of rows that left the table, never drawn again")
    options = parser.parse_args()

    units = options.units if options.units else sorted(UNIT_TESTS)
    unknown = [unit for unit in units if unit not in UNIT_TESTS]
    if unknown:
        sys.exit(f"mutants_draw: no test is mapped for {' '.join(unknown)}")
    missing = [unit for unit in units if not Path(f"rtl/{unit}.v").exists()]
    if missing:
        sys.exit(f"mutants_draw: rtl files missing for {' '.join(missing)}")

    rows = read_rows()
    taken = {(fields[2], fields[3]) for fields in rows}
    numbers = [int(fields[0][1:]) for fields in rows if re.fullmatch(r"m\d+", fields[0])]
    next_number = max(numbers, default=0) + 1

    # Candidate lines, sorted so the draw only depends on the sources
    pool = {"control": [], "data": []}
    pools = {unit: {"control": [], "data": []} for unit in units}
    faults = {}
    for unit in units:
        path = Path(f"rtl/{unit}.v")
        for number, kind, line_faults in candidates(path):
            key = f"{path}:{number}"
            if (str(path), str(number)) in taken or key in options.exclude:
                continue
            pool[kind].append(key)
            pools[unit][kind].append(key)
            faults[key] = (unit, kind, line_faults)

    control_count = options.count // 2
    data_count = options.count - control_count
    if options.per_unit:
        kinds, size, existing = plan(units, rows, options.count, options.min_rows,
                                     options.min_lines, pools)
        drawn = []
        for unit in units:
            for kind in ("control", "data"):
                drawn += seeded_shuf(sorted(pools[unit][kind]), kinds[unit][kind],
                                     f"{options.seed}-{unit}-{kind}")
            if kinds[unit]["control"] or kinds[unit]["data"]:
                print(f"mutants_draw: {unit:<15} {size[unit]:>4} lines of logic, "
                      f"{existing[unit]} rows, drawing {kinds[unit]['control']} control "
                      f"and {kinds[unit]['data']} data", file=sys.stderr)
    else:
        drawn = seeded_shuf(sorted(pool["control"]), control_count,
                            options.seed + "-control")
        drawn += seeded_shuf(sorted(pool["data"]), data_count, options.seed + "-data")
    if len(drawn) < options.count:
        print(f"mutants_draw: only {len(drawn)} candidate lines for {options.count} rows "
              f"({len(pool['control'])} control, {len(pool['data'])} data)",
              file=sys.stderr)

    new_rows = []
    for key in drawn:
        unit, kind, line_faults = faults[key]
        file_name, number = key.rsplit(":", 1)
        line = Path(file_name).read_text().split("\n")[int(number) - 1]
        # Operator faults first; a complemented right side only where no
        # operator applies, or it would take most of the draw
        usable = [index for index, fault in enumerate(line_faults)
                  if fault[0] != "right side complemented"]
        if not usable:
            usable = list(range(len(line_faults)))
        labels = [str(index) for index in usable]
        choice = int(seeded_shuf(labels, 1, f"{options.seed}-{key}")[0])
        _, start, end, replacement = line_faults[choice]
        change = unique_change(line, start, end, replacement)
        if change is None:
            print(f"mutants_draw: no unique change on {key}, skipped", file=sys.stderr)
            continue
        old, new = change
        new_rows.append([f"m{next_number:02d}", unit, file_name, number, kind, old, new,
                         UNIT_TESTS[unit]])
        next_number += 1

    text = "".join("\t".join(str(field) for field in row) + "\n" for row in new_rows)
    if options.dry_run:
        sys.stdout.write(text)
        return
    with TABLE.open("a") as table:
        table.write(text)
    print(f"mutants_draw: {len(new_rows)} rows added to {TABLE}")


if __name__ == "__main__":
    main()
