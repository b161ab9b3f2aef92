#!/usr/bin/env python3
"""Performance figures of a top-level run."""

import argparse
import re
import sys
from pathlib import Path

CLOCK_NS = 2.5
ENGINE_MACS = 16 * 32
NAMES = ("CYCLES", "BUSY", "MAC", "BARRIER_IDLE", "CACHE_LOOKUPS", "CACHE_HITS",
         "CACHE_MISSES", "CACHE_MERGES", "GRAPHS", "JOBS", "READ_BEATS", "WRITE_BEATS",
         "LAYER_BUSY", "CONV_BUSY", "CONV_MAC")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="run folder holding result and run.log")
    parser.add_argument("--graphs", type=int, required=True)
    args = parser.parse_args()
    folder = Path(args.folder)

    # Refuse a run that did not pass or printed no counters
    result = (folder / "result").read_text().split() if (folder / "result").exists() else []
    if not result or result[0] != "PASS":
        print(f"perf: the run did not pass ({' '.join(result) or 'no result'})")
        return 1
    counters = {}
    for line in (folder / "run.log").read_text().splitlines():
        match = re.search(r"\]: perf (\d+) (\d+)$", line)
        if match:
            counters[int(match.group(1))] = int(match.group(2))
    if sorted(counters) != list(range(len(NAMES))):
        print(f"perf: expected {len(NAMES)} counters in run.log, found {len(counters)}")
        return 1
    values = dict(zip(NAMES, (counters[index] for index in range(len(NAMES)))))
    busy = values["BUSY"]
    if busy == 0:
        print("perf: BUSY reads 0, so no figure can be given")
        return 1

    # Figures that counters 0 and 1 give
    print(f"perf: wall time of the run, case generation included, {float(result[1]):.0f} s")
    print(f"perf: CYCLES {values['CYCLES']}, BUSY {busy}")
    print(f"perf: {args.graphs} graphs in {busy} busy cycles, {busy / args.graphs:.0f} cycles "
          f"a graph, {args.graphs / (busy * CLOCK_NS * 1e-9):.0f} graphs/s at {CLOCK_NS} ns")

    # Targets that need the other counters
    targets = (
        ("GEMM MAC utilization over the convolution layers", ("CONV_MAC", "CONV_BUSY"),
         lambda v: v["CONV_MAC"] / (ENGINE_MACS * v["CONV_BUSY"]), ">= 65%"),
        ("barrier idle", ("BARRIER_IDLE", "LAYER_BUSY"),
         lambda v: v["BARRIER_IDLE"] / v["LAYER_BUSY"], "< 15%"),
        ("encoding-cache hit rate", ("CACHE_LOOKUPS", "CACHE_HITS"),
         lambda v: v["CACHE_HITS"] / v["CACHE_LOOKUPS"], ">= 95%"),
    )
    for name, needed, figure, target in targets:
        zero = [counter for counter in needed if values[counter] == 0]
        if zero:
            verb = "reads" if len(zero) == 1 else "read"
            print(f"perf: {name} not measured, {' and '.join(zero)} {verb} 0 (target {target})")
        else:
            print(f"perf: {name} {100 * figure(values):.1f}% (target {target})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
