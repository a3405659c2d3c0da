#!/usr/bin/env python3
"""Line, branch and cover point report of the RTL from the merged Verilator coverage database."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

UNITS = [
    ("pk_dfe_top", "top"), ("pk_rst_sync", "top"), ("pk_adapt", "adapt"), ("pk_dfe", "dfe"),
    ("pk_ec", "ec"), ("pk_ffe", "ffe"), ("pk_lc", "lc"), ("pk_mon", "mon"), ("pk_regs", "regs"),
    ("pk_seq", "seq"), ("pk_tr", "tr"),
]


def unit_of(path):
    name = Path(path).name
    for prefix, unit in UNITS:
        if name.startswith(prefix):
            return unit
    return "other"


def read_info(path):
    """DA records of every rtl/ file of an lcov file written by verilator_coverage."""
    lines = defaultdict(dict)
    current = None
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if text.startswith("SF:"):
            match = re.search(r"(?:^|/)(rtl/[^/]+\.v)$", text[3:])
            current = match.group(1) if match else None
        elif text.startswith("DA:"):
            if current:
                line, count = text[3:].split(",")[:2]
                lines[current][int(line)] = lines[current].get(int(line), 0) + int(count)
        elif text == "end_of_record" or text.startswith(("BRDA:", "BRF:", "BRH:", "LF:", "LH:", "TN:")):
            pass
        elif text:
            sys.exit(f"coverage: {path} line {number} not understood: {text}")
    return lines


def read_points(path):
    """Branch points of rtl/ files and cover points, each summed over instances and builds.
    A branch is one source branch, whichever instance or parameter set took it."""
    branches = defaultdict(lambda: defaultdict(int))
    points = defaultdict(int)
    for number, text in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not text.startswith("C '"):
            continue
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            sys.exit(f"coverage: {path} line {number} not understood")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        kind = fields.get("t")
        count = int(match.group(2))
        if kind == "branch":
            name = re.search(r"(?:^|/)(rtl/[^/]+\.v)$", fields.get("f", ""))
            if name:
                key = (int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
                branches[name.group(1)][key] += count
        elif kind == "user":
            module = fields.get("page", "").split("/", 1)[-1].split("__")[0]
            points[f"{module}.{fields.get('o', '?')}"] += count
        elif kind == "covergroup":
            points[fields.get("h", "?")] += count
    return branches, points


def read_exclusions(path):
    """Rows 'rtl/file.v:first[-last] | source text of line first | reason' and
    'cover module.point | reason'."""
    lines, covers = [], {}
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|")]
        if parts[0].startswith("cover ") and len(parts) == 2 and parts[1]:
            covers[parts[0][6:].strip()] = parts[1]
            continue
        match = re.match(r"(rtl/[\w.]+):(\d+)(?:-(\d+))?$", parts[0])
        if not match or len(parts) != 3 or not parts[1] or not parts[2]:
            sys.exit(f"coverage: {path} line {number} needs a place, its source text and a reason")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        lines.append((match.group(1), first, last, parts[1], parts[2], number))
    return lines, covers


def place_exclusion(file_name, first, last, source, row):
    """The excluded lines, found by their first line's text nearest the given number."""
    text = [line.strip() for line in Path(file_name).read_text().splitlines()]
    found = [i + 1 for i, line in enumerate(text) if line == source]
    if not found:
        sys.exit(f"coverage: exclusion row {row}: '{source}' is no longer in {file_name}")
    start = min(found, key=lambda line: abs(line - first))
    return range(start, start + last - first + 1)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--dat", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--cover-source", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--uncovered", required=True)
    args = parser.parse_args()

    lines = read_info(args.info)
    branches, points = read_points(args.dat)
    excluded, cover_reasons = read_exclusions(args.exclusions)
    failures = []

    # Files of continuous assignments alone carry no points
    rtl_files = [line.strip() for line in Path(args.rtl_list).read_text().splitlines()
                 if line.strip().startswith("rtl/") and line.strip().endswith(".v")]
    for name in rtl_files:
        if name not in lines:
            print(f"{name} has no line or branch points")

    # Exclusions
    dropped = defaultdict(set)
    for name, first, last, source, reason, row in excluded:
        for line in place_exclusion(name, first, last, source, row):
            dropped[name].add(line)
        if not any(line in lines.get(name, {}) for line in dropped[name]):
            failures.append(f"exclusion row {row} ({name}:{first}) covers no point")

    # Lines and branches per file and unit
    totals = defaultdict(lambda: [0, 0, 0, 0])
    uncovered = []
    for name in sorted(lines):
        skip = dropped.get(name, set())
        file_lines = {k: v for k, v in lines[name].items() if k not in skip}
        file_branches = {k: v for k, v in branches.get(name, {}).items() if k[0] not in skip}
        counts = [sum(1 for v in file_lines.values() if v > 0), len(file_lines),
                  sum(1 for v in file_branches.values() if v > 0), len(file_branches)]
        for key in (name, "unit " + unit_of(name), "all"):
            totals[key] = [a + b for a, b in zip(totals[key], counts)]
        uncovered += [f"{name}:{k} line" for k, v in sorted(file_lines.items()) if v == 0]
        uncovered += [f"{name}:{k[0]} branch {k[2]}" for k, v in sorted(file_branches.items()) if v == 0]
    Path(args.uncovered).write_text("\n".join(uncovered) + "\n")

    print(f"{'RTL':<24} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    for key in [k for k in sorted(totals) if k.startswith("unit ")] + ["all"] + \
            [k for k in sorted(totals) if k.startswith("rtl/")]:
        lh, lt, bh, bt = totals[key]
        flag = "" if key.startswith("rtl/") or min(percent(lh, lt), percent(bh, bt)) >= args.goal \
            else "  below the goal"
        print(f"{key:<24} {lh:>7} of {lt:>5} {percent(lh, lt):>6.1f} {bh:>7} of {bt:>5} "
              f"{percent(bh, bt):>6.1f}{flag}")
        if key == "all":
            print()
    lh, lt, bh, bt = totals["all"]
    if lt == 0 or bt == 0:
        failures.append("no RTL lines or branches in the database")
    if percent(lh, lt) < args.goal:
        failures.append(f"line coverage {percent(lh, lt):.1f} % is below {args.goal:.0f} %")
    if percent(bh, bt) < args.goal:
        failures.append(f"branch coverage {percent(bh, bt):.1f} % is below {args.goal:.0f} %")

    # Cover points of the plan, each found in the database
    source = Path(args.cover_source).read_text()
    planned = []
    module = None
    for text in source.splitlines():
        match = re.match(r"\s*module\s+(\w+)", text)
        if match:
            module = match.group(1)
        match = re.match(r"\s*(c_\w+)\s*:\s*cover\s+property", text)
        if match:
            planned.append(f"{module}.{match.group(1)}")
    print(f"\n{'cover point':<40} {'count':>10}")
    hit = 0
    for name in sorted(set(planned) | set(points)):
        if name not in points:
            failures.append(f"cover point {name} is not in the database")
            continue
        count = points[name]
        note = ""
        if count:
            hit += 1
        elif name in cover_reasons:
            note = "  miss: " + cover_reasons[name]
        else:
            note = "  miss"
            failures.append(f"cover point {name} was not hit and has no reason listed")
        print(f"{name:<40} {count:>10}{note}")
    print(f"{hit} of {len(set(planned) | set(points))} cover points hit")
    for name in cover_reasons:
        if name not in points:
            failures.append(f"exclusion of cover point {name}, which does not exist")

    for failure in failures:
        print("coverage: " + failure)
    print("coverage: " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
