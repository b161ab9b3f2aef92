#!/usr/bin/env python3
"""Line and branch coverage of the RTL

Reads the LCOV file that the coverage merge writes from every Verilator run of
make test, keeps the design's own source files and prints line and branch
coverage per unit folder and in all. Exits 1 when the file is missing or holds a
line it cannot parse, or when no RTL file is in it. A figure under the target, or a
design file that no run measured, is reported as MISS and does not change the exit
status, because a missed target is listed in the known issues rather than failing the
build. A design file that holds only continuous assignments and instances has no line
or branch for Verilator to count, so it is listed apart and does not count as
unmeasured.
"""

import argparse
import collections
import fnmatch
import pathlib
import re
import sys

# Files left out of the figures, each with its reason
EXCLUDED = {
    "rtl/*/*_checker.sv": "bound assertion checkers, not design logic",
    "rtl/macro_models/*": "simulation models of the PDK's memory macros, replaced in layout",
    "rtl/pkg/*": "type and constant definitions only",
    "rtl/if/*": "interfaces with their modports, no statements",
    "rtl/*/*_pkg.sv": "type and constant definitions only",
}


# Procedural code, the only code that Verilator's line coverage counts
PROCEDURAL = re.compile(r"^\s*(always\w*|initial|final|function|task)\b", re.MULTILINE)
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.DOTALL)


def excluded(path):
    return any(fnmatch.fnmatch(path, pattern) for pattern in EXCLUDED)


def procedural(path):
    """Whether a source file holds code that line coverage can count"""
    return bool(PROCEDURAL.search(COMMENT.sub("", path.read_text())))


def parse(info_path):
    """Line hits and branch hits per source file"""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    for number, text in enumerate(info_path.read_text().splitlines(), 1):
        if not text or text.startswith(("TN:", "FN:", "FNDA:", "FNF:", "FNH:")):
            continue
        if text.startswith("SF:"):
            current = text[3:]
        elif text == "end_of_record":
            current = None
        elif current is None:
            raise ValueError(f"{info_path}:{number}: record outside a source file: {text}")
        elif text.startswith("DA:"):
            line, hits = text[3:].split(",")[:2]
            lines[current][int(line)] = max(lines[current].get(int(line), 0), int(hits))
        elif text.startswith("BRDA:"):
            line, block, branch, hits = text[5:].split(",")
            key = (int(line), block, branch)
            count = 0 if hits == "-" else int(hits)
            branches[current][key] = max(branches[current].get(key, 0), count)
        elif text.startswith(("LF:", "LH:", "BRF:", "BRH:")):
            continue
        else:
            raise ValueError(f"{info_path}:{number}: unparsed line: {text}")
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info", type=pathlib.Path)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--root", type=pathlib.Path, default=None, help="repository root")
    args = parser.parse_args()

    if not args.info.is_file():
        print(f"coverage: no coverage data {args.info}")
        print("RESULT: FAIL")
        return 1
    try:
        lines, branches = parse(args.info)
    except ValueError as error:
        print(f"coverage: {error}")
        print("RESULT: FAIL")
        return 1

    # Sum hits per unit folder
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path in sorted(set(lines) | set(branches)):
        if not path.startswith("rtl/") or excluded(path):
            continue
        unit = "/".join(path.split("/")[1:-1])
        line_hits = lines.get(path, {})
        branch_hits = branches.get(path, {})
        units[unit][0] += sum(1 for hits in line_hits.values() if hits)
        units[unit][1] += len(line_hits)
        units[unit][2] += sum(1 for hits in branch_hits.values() if hits)
        units[unit][3] += len(branch_hits)
    if not units:
        print("coverage: no RTL source file in the coverage data")
        print("RESULT: FAIL")
        return 1

    # Print per unit and in all
    print(f"{'unit':<16} {'lines':>16} {'branches':>16}")
    totals = [0, 0, 0, 0]
    for unit, counts in sorted(units.items()):
        totals = [a + b for a, b in zip(totals, counts)]
        print(f"{unit:<16} {counts[0]:>6}/{counts[1]:<6} {percent(counts[0], counts[1]):5.1f}%"
              f" {counts[2]:>6}/{counts[3]:<6} {percent(counts[2], counts[3]):5.1f}%")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'all':<16} {totals[0]:>6}/{totals[1]:<6} {line_percent:5.1f}%"
          f" {totals[2]:>6}/{totals[3]:<6} {branch_percent:5.1f}%")
    print("excluded:")
    for pattern, reason in EXCLUDED.items():
        print(f"  {pattern}: {reason}")

    # List the design files that no run measured
    measured = set(lines) | set(branches)
    root = args.info.resolve().parents[2] if args.root is None else args.root
    missing = sorted(
        path for path in (root / "rtl").rglob("*.sv")
        if not excluded(str(path.relative_to(root))) and str(path.relative_to(root)) not in measured)
    unmeasured = [str(path.relative_to(root)) for path in missing if procedural(path)]
    countless = [str(path.relative_to(root)) for path in missing if not procedural(path)]
    print(f"no lines to count: {len(countless)} files with only continuous assignments and instances")
    for path in countless:
        print(f"  {path}")
    print(f"not measured: {len(unmeasured)} files that no coverage run compiled")
    for path in unmeasured:
        print(f"  {path}")

    # Compare with the target, which covers every design file
    for name, value in (("line", line_percent), ("branch", branch_percent)):
        if unmeasured:
            verdict = f"MISS ({len(unmeasured)} files not measured)"
        else:
            verdict = "met" if value >= args.target else "MISS"
        print(f"coverage: {name} {value:.1f}% of the measured files against {args.target:.0f}%: {verdict}")
    print("RESULT: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
