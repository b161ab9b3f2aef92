#!/usr/bin/env python3
"""Cover points of the test plan

Reads the coverage file that the coverage merge writes from every Verilator run and
prints each covergroup's bins with their hits. Every covergroup declared in the
testbench sources must be in the file. A bin never hit, or a covergroup that no run
compiled, fails the check unless it is excluded below with its reason. Ignored and
illegal bins are listed but never fail.
"""

import argparse
import collections
import pathlib
import re
import sys

# Bins left out of the check, each with its reason
EXCLUDED = {
    "cg_op.x_opcode_sequence.scw_x_message":
        "SCW is defined only in an update sequence, and the case generator never puts it in a "
        "message sequence",
    "cg_pairing.x_outcome_trigger.alone_only_graph_x_window_full":
        "a full window holds 16 graphs, so it never forms a wave from its only graph",
}

# Testbench sources whose covergroups the check expects
SOURCES = ("dv/cover/*.sv", "dv/unit/*/*.sv")

COVERGROUP = re.compile(r"^\s*covergroup\s+(\w+)", re.MULTILINE)


def declared_groups(root):
    """Covergroup names per source file"""
    groups = {}
    for pattern in SOURCES:
        for path in sorted(root.glob(pattern)):
            for name in COVERGROUP.findall(path.read_text()):
                groups[name] = str(path.relative_to(root))
    return groups


def parse(data_path):
    """Hits of every covergroup bin, keyed by covergroup, point and bin"""
    bins = collections.defaultdict(dict)
    kinds = {}
    for number, line in enumerate(data_path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ValueError(f"{data_path}:{number}: unparsed line")
        fields = {}
        for field in match.group(1).split("\x01"):
            if field:
                key, _, value = field.partition("\x02")
                fields[key] = value
        if fields.get("t") != "covergroup":
            continue
        name = fields.get("h", "")
        parts = name.split(".", 2)
        if len(parts) != 3:
            raise ValueError(f"{data_path}:{number}: covergroup bin without group, point and bin: {name}")
        group, point, bin_name = parts
        bins[group][(point, bin_name)] = bins[group].get((point, bin_name), 0) + int(match.group(2))
        kinds[name] = fields.get("bin_type", "")
    return bins, kinds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", type=pathlib.Path, help="merged coverage file")
    parser.add_argument("--root", type=pathlib.Path, default=pathlib.Path("."), help="repository root")
    args = parser.parse_args()

    if not args.data.is_file():
        print(f"cover points: no coverage data {args.data}")
        print("RESULT: FAIL")
        return 1
    try:
        bins, kinds = parse(args.data)
    except ValueError as error:
        print(f"cover points: {error}")
        print("RESULT: FAIL")
        return 1
    declared = declared_groups(args.root)
    if not declared:
        print(f"cover points: no covergroup in {', '.join(SOURCES)}")
        print("RESULT: FAIL")
        return 1

    # Print every bin, marking the ones never hit
    missed = []
    excluded_seen = []
    for group in sorted(set(declared) | set(bins)):
        source = declared.get(group, "not in the testbench sources")
        if group not in bins:
            print(f"{group} ({source}): not measured, no coverage run compiled it")
            missed.append(f"{group}: not measured")
            continue
        print(f"{group} ({source})")
        for (point, bin_name), hits in sorted(bins[group].items()):
            full = f"{group}.{point}.{bin_name}"
            kind = kinds.get(full, "")
            if kind in ("ignore", "illegal"):
                mark = kind
            elif hits:
                mark = "hit"
            elif full in EXCLUDED:
                mark = "excluded"
                excluded_seen.append(full)
            else:
                mark = "MISS"
                missed.append(full)
            print(f"  {point + '.' + bin_name:<56} {hits:>12}  {mark}")

    print("excluded:")
    for full, reason in EXCLUDED.items():
        print(f"  {full}: {reason}")
    total = sum(len(group_bins) for group_bins in bins.values())
    print(f"cover points: {len(declared)} covergroups declared, {len(bins)} measured, {total} bins, "
          f"{len(missed)} missed, {len(excluded_seen)} excluded")
    for full in missed:
        print(f"  missed: {full}")
    print("RESULT: PASS" if not missed else "RESULT: FAIL")
    return 0 if not missed else 1


if __name__ == "__main__":
    sys.exit(main())
