#!/usr/bin/env python3
"""Sign-off check of one finished layout."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(block, message):
    print(f"pnr-check: FAIL {block}: {message}")
    sys.exit(1)


def read(block, path):
    if not path.is_file():
        fail(block, f"missing report {path}")
    return path.read_text()


def main():
    if len(sys.argv) != 3:
        print("usage: check.py WORK_FOLDER DESIGN")
        sys.exit(2)
    work = Path(sys.argv[1])
    block = sys.argv[2]
    reports = work / "reports" / "asap7" / block / "base"
    logs = work / "logs" / "asap7" / block / "base"
    results = work / "results" / "asap7" / block / "base"

    # Check that the final stage finished
    for path in (results / "6_final.v", results / "6_final.def", reports / "6_finish.rpt"):
        if not path.is_file() or path.stat().st_size == 0:
            fail(block, f"missing result {path}")

    # Read slack per corner and routing from the sign-off report
    figures = {}
    slack = {}
    pattern_corner = re.compile(r"corner (\S+) setup (-?[0-9.]+) hold (-?[0-9.]+)")
    pattern_count = re.compile(r"(signal_nets|unrouted_nets|routed) ([0-9]+)")
    for line in read(block, reports / "6_signoff.rpt").splitlines():
        if not line.strip():
            continue
        match = pattern_corner.fullmatch(line.strip())
        if match:
            slack[match.group(1)] = (float(match.group(2)), float(match.group(3)))
            continue
        match = pattern_count.fullmatch(line.strip())
        if match:
            figures[match.group(1)] = int(match.group(2))
            continue
        fail(block, f"unparsed line in 6_signoff.rpt: {line!r}")
    for corner in CORNERS:
        if corner not in slack:
            fail(block, f"no slack for corner {corner}")
    for key in ("signal_nets", "unrouted_nets", "routed"):
        if key not in figures:
            fail(block, f"no {key} in 6_signoff.rpt")

    # Read the router's last violation count
    route_log = read(block, logs / "5_2_route.log")
    counts = re.findall(r"Number of violations = ([0-9]+)", route_log)
    if not counts:
        fail(block, "no violation count in the routing log")
    violations = int(counts[-1])
    drc = reports / "5_route_drc.rpt"
    listed = 0
    if drc.is_file():
        listed = len(re.findall(r"violation type", drc.read_text()))

    # Report, then judge every figure
    misses = []
    for corner in CORNERS:
        setup, hold = slack[corner]
        print(f"pnr-check: {block} {corner} setup {setup:.1f} ps hold {hold:.1f} ps")
        if setup < 0:
            misses.append(f"setup slack {setup:.1f} ps at {corner}")
        if hold < 0:
            misses.append(f"hold slack {hold:.1f} ps at {corner}")
    print(f"pnr-check: {block} nets {figures['signal_nets']}, unrouted {figures['unrouted_nets']}, "
          f"router violations {violations} ({listed} listed)")
    if figures["signal_nets"] == 0:
        misses.append("no signal nets")
    if figures["unrouted_nets"] != 0 or figures["routed"] != 1:
        misses.append(f"{figures['unrouted_nets']} unrouted nets")
    if violations != 0 or listed != 0:
        misses.append(f"{max(violations, listed)} router DRC violations")
    if misses:
        fail(block, ", ".join(misses))
    print(f"pnr-check: PASS {block}")


if __name__ == "__main__":
    main()
