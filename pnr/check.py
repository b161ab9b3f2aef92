#!/usr/bin/env python3
"""Sign-off check of one finished layout."""

import argparse
import filecmp
import re
import sys
from pathlib import Path

CLOCK = "clk"
CLOCK_PERIOD = 2500.0
# Process corner in the names of the standard-cell Liberty files of each timing corner
CORNERS = {"WC": "_SS_", "BC": "_FF_"}
CELL_LIBRARY = "asap7sc7p5t_"
# Timing reports a slack near 1e30 where no path is constrained.
NO_PATH = 1e20
DELAYS = {(edge, bound) for edge in ("rise", "fall") for bound in ("min", "max")}


class Layout:
    def __init__(self, work, block):
        self.block = block
        self.reports = work / "reports" / "asap7" / block / "base"
        self.logs = work / "logs" / "asap7" / block / "base"
        self.results = work / "results" / "asap7" / block / "base"
        self.netlist = work / "syn" / block / f"{block}.v"
        self.misses = []

    def miss(self, message):
        self.misses.append(message)

    def present(self, path):
        if not path.is_file() or path.stat().st_size == 0:
            self.miss(f"missing or empty {path.name}")
            return False
        return True

    def read(self, path):
        return path.read_text(errors="replace") if self.present(path) else None


def display(path):
    try:
        return str(path.resolve().relative_to(Path.cwd().resolve()))
    except ValueError:
        return str(path)


def own_constraints(guide):
    # Read the rows of the guide's table of blocks with constraints of their own
    rows = {}
    lines = guide.read_text().splitlines() if guide.is_file() else []
    for index, line in enumerate(lines):
        if re.split(r"\s{2,}", line.strip()) == ["Block", "Constraints", "Reason"]:
            break
    else:
        return rows
    current = None
    for line in lines[index + 2:]:
        if line.startswith("="):
            break
        match = re.match(r"``(\S+)``\s+``(\S+)``\s*(.*)$", line)
        if match:
            current = match.group(1)
            rows[current] = [match.group(2), match.group(3).strip()]
        elif current and line.strip():
            rows[current][1] = (rows[current][1] + " " + line.strip()).strip()
    return rows


def check_constraints(layout, used, shared, guide):
    # Compare the flow's copy of its constraints with the file that the gate names
    copy = layout.results / "1_2_yosys.sdc"
    if not copy.is_file():
        layout.miss("missing 1_2_yosys.sdc, the flow's copy of its constraints")
    elif not used.is_file() or not filecmp.cmp(copy, used, shallow=False):
        layout.miss(f"the run's constraints differ from {display(used)}")
    if used.resolve() == shared.resolve():
        return
    listed = own_constraints(guide).get(layout.block)
    if not listed or Path(listed[0]).resolve() != used.resolve() or not listed[1]:
        layout.miss(f"constraints {display(used)} are not {display(shared)}, and "
                    f"{display(guide)} gives no reason for them")


def check_order(layout):
    # Refuse figures from files that an earlier run left behind
    start = layout.results / "1_2_yosys.sdc"
    chain = [start, layout.logs / "5_2_route.log", layout.results / "6_final.def",
             layout.results / "6_final.spef", layout.reports / "6_signoff.rpt",
             layout.logs / "6_report.log"]
    after_def = [layout.results / "6_final.v", layout.reports / "6_finish.rpt",
                 layout.reports / "6_signoff.sdc", layout.reports / "6_signoff_setup.rpt",
                 layout.reports / "6_signoff_parasitics.rpt"]
    if not all(path.is_file() for path in chain + after_def):
        return
    times = [path.stat().st_mtime for path in chain]
    for earlier, later, time_earlier, time_later in zip(chain, chain[1:], times, times[1:]):
        if time_later < time_earlier:
            layout.miss(f"{later.name} is older than {earlier.name}")
    final = layout.results / "6_final.def"
    for path in after_def:
        if path.stat().st_mtime < final.stat().st_mtime:
            layout.miss(f"{path.name} is older than {final.name}")
    drc = layout.reports / "5_route_drc.rpt"
    if drc.is_file() and drc.stat().st_mtime < start.stat().st_mtime:
        layout.miss(f"{drc.name} is older than the run")


def read_signoff(layout):
    # Parse every line of the sign-off report
    text = layout.read(layout.reports / "6_signoff.rpt")
    if text is None:
        return None
    report = {"clocks": {}, "ports": {}, "libraries": {}, "corners": {}, "counts": {}}
    patterns = [
        ("design", re.compile(r"design (\S+)")),
        ("clock", re.compile(r"clock (\S+) period (-?[0-9.]+) virtual ([01]) sources ?(.*)")),
        ("port", re.compile(r"port (input|output|inout) (\S+)")),
        ("library", re.compile(r"library (\S+) (\S+)")),
        ("corner", re.compile(r"corner (\S+) setup (-?[0-9.]+) hold (-?[0-9.]+)")),
        ("count", re.compile(r"(instances|signal_nets|unrouted_nets|routed|unannotated_drivers|"
                             r"unknown_drivers) ([0-9]+)")),
        ("end", re.compile(r"end")),
    ]
    for line in text.splitlines():
        if not line.strip():
            continue
        for kind, pattern in patterns:
            match = pattern.fullmatch(line.strip())
            if match:
                break
        else:
            layout.miss(f"unparsed line in 6_signoff.rpt: {line!r}")
            return None
        if kind == "design":
            report["design"] = match.group(1)
        elif kind == "clock":
            report["clocks"][match.group(1)] = (float(match.group(2)), match.group(3) == "1",
                                                match.group(4).split())
        elif kind == "port":
            report["ports"][match.group(2)] = match.group(1)
        elif kind == "library":
            report["libraries"].setdefault(match.group(1), []).append(match.group(2))
        elif kind == "corner":
            report["corners"][match.group(1)] = (float(match.group(2)), float(match.group(3)))
        elif kind == "count":
            report["counts"][match.group(1)] = int(match.group(2))
        else:
            report["end"] = True
    if not report.get("end"):
        layout.miss("6_signoff.rpt stops before its end")
        return None
    return report


def check_identity(layout, report):
    # Tie the report to this block's routed layout and to its synthesized netlist
    if report.get("design") != layout.block:
        layout.miss(f"6_signoff.rpt is of design {report.get('design')}")
    definition = layout.results / "6_final.def"
    if layout.present(definition):
        design = components = None
        with definition.open(errors="replace") as lines:
            for line in lines:
                design = design or re.match(r"DESIGN (\S+) ;", line)
                components = re.match(r"COMPONENTS ([0-9]+) ;", line)
                if components:
                    break
        if not design or design.group(1) != layout.block:
            layout.miss("6_final.def is not of this block")
        if not components or int(components.group(1)) != report["counts"].get("instances"):
            layout.miss("6_signoff.rpt and 6_final.def differ in their instances")
    for name in ("6_final.v", "6_final.odb"):
        layout.present(layout.results / name)
    copy = layout.results / "1_2_yosys.v"
    if not copy.is_file() or not layout.netlist.is_file():
        layout.miss("missing synthesized netlist or the flow's copy of it")
    elif not filecmp.cmp(copy, layout.netlist, shallow=False):
        layout.miss(f"the layout did not start from {display(layout.netlist)}")


def check_clocks(layout, report):
    # Require the stated clock on its port and no other period
    clocks = report["clocks"]
    if CLOCK not in clocks:
        layout.miss(f"no clock {CLOCK}")
    else:
        period, virtual, sources = clocks[CLOCK]
        if virtual or sources != [CLOCK]:
            layout.miss(f"clock {CLOCK} is not on port {CLOCK}")
    for name, (period, virtual, sources) in clocks.items():
        if period != CLOCK_PERIOD:
            layout.miss(f"clock {name} has a period of {period:g} ps, not {CLOCK_PERIOD:g} ps")
    return {sources[0] for period, virtual, sources in clocks.values() if sources}


def check_ports(layout, report, clock_ports):
    # Require a minimum and a maximum delay, rising and falling, on every data port
    text = layout.read(layout.reports / "6_signoff.sdc")
    if text is None:
        return
    pattern = re.compile(r"set_(input|output)_delay\s+(-?[0-9.]+)\s+(.*?)\s*"
                         r"\[get_ports (\{[^}]*\}|\S+)\]\s*")
    delays = {}
    for line in text.splitlines():
        if not re.match(r"set_(input|output)_delay\b", line):
            continue
        match = pattern.fullmatch(line.strip())
        if not match:
            layout.miss(f"unparsed line in 6_signoff.sdc: {line!r}")
            return
        options = match.group(3).split()
        clock = re.search(r"-clock \[get_clocks \{?([^}\]\s]+)\}?\]", match.group(3))
        if not clock or clock.group(1) not in report["clocks"]:
            layout.miss(f"a port delay without a clock of the run: {line!r}")
            return
        edges = [edge for edge in ("rise", "fall") if f"-{edge}" in options] or ["rise", "fall"]
        bounds = [bound for bound in ("min", "max") if f"-{bound}" in options] or ["min", "max"]
        for port in match.group(4).strip("{}").split():
            kind = delays.setdefault((match.group(1), port), set())
            kind.update((edge, bound) for edge in edges for bound in bounds)
    lacking = []
    for port, direction in sorted(report["ports"].items()):
        if direction == "input" and port in clock_ports:
            continue
        for kind in ("input", "output") if direction == "inout" else (direction,):
            if delays.get((kind, port), set()) != DELAYS:
                lacking.append(port)
    if not report["ports"]:
        layout.miss("no ports in 6_signoff.rpt")
    if lacking:
        layout.miss(f"{len(lacking)} ports lack a minimum or maximum delay (first {lacking[0]})")


def check_setup(layout):
    # Fail on every warning of the constraints' own check
    text = layout.reports / "6_signoff_setup.rpt"
    if not text.is_file():
        layout.miss(f"missing {text.name}")
        return
    for line in text.read_text(errors="replace").splitlines():
        if line.strip() and not line.startswith(" "):
            layout.miss(f"constraints check: {line.strip()}")


def check_corners(layout, report):
    # Require both corners with their own Liberty files and a timed path in each
    for corner, process in CORNERS.items():
        cells = [name for name in report["libraries"].get(corner, []) if name.startswith(CELL_LIBRARY)]
        if not cells:
            layout.miss(f"no cell libraries at corner {corner}")
        elif not all(process in name for name in cells):
            layout.miss(f"corner {corner} reads cell libraries of another process corner")
        if corner not in report["corners"]:
            layout.miss(f"no slack for corner {corner}")
            continue
        setup, hold = report["corners"][corner]
        print(f"pnr-check: {layout.block} {corner} setup {setup:.1f} ps hold {hold:.1f} ps")
        if max(abs(setup), abs(hold)) > NO_PATH:
            layout.miss(f"no constrained path at {corner}")
            continue
        if setup < 0:
            layout.miss(f"setup slack {setup:.1f} ps at {corner}")
        if hold < 0:
            layout.miss(f"hold slack {hold:.1f} ps at {corner}")
    for corner in report["corners"]:
        if corner not in CORNERS:
            layout.miss(f"unknown corner {corner}")


def check_extraction(layout, report):
    # Require extracted parasitics on every loaded net
    log = layout.read(layout.logs / "6_report.log")
    if log is not None:
        if "Falling back to global route-based estimates" in log:
            layout.miss("the final report timed estimated wires")
        if "Elapsed time:" not in log:
            layout.miss("the final report stopped early")
    layout.present(layout.results / "6_final.spef")
    annotation = layout.read(layout.reports / "6_signoff_parasitics.rpt")
    if annotation is not None and not re.search(r"Found [0-9]+ unannotated drivers", annotation):
        layout.miss("no driver count in 6_signoff_parasitics.rpt")
    counts = report["counts"]
    for key in ("unannotated_drivers", "unknown_drivers"):
        if key not in counts:
            layout.miss(f"no {key} in 6_signoff.rpt")
        elif counts[key]:
            layout.miss(f"{counts[key]} {key.replace('_', ' ')} in the parasitics")


def check_routing(layout, report):
    # Read the router's last violation count and the nets left without wire
    counts = report["counts"]
    for key in ("signal_nets", "unrouted_nets", "routed"):
        if key not in counts:
            layout.miss(f"no {key} in 6_signoff.rpt")
            return
    route_log = layout.read(layout.logs / "5_2_route.log")
    if route_log is None:
        return
    found = list(re.finditer(r"Number of violations = ([0-9]+)", route_log))
    complete = route_log.rfind("Complete detail routing.")
    if not found:
        layout.miss("no violation count in the routing log")
        return
    if complete < found[-1].start() or "Elapsed time:" not in route_log[complete:]:
        layout.miss("the router stopped early")
    violations = int(found[-1].group(1))
    drc = layout.reports / "5_route_drc.rpt"
    listed = len(re.findall(r"violation type", drc.read_text())) if drc.is_file() else 0
    if not drc.is_file():
        layout.miss(f"missing {drc.name}")
    print(f"pnr-check: {layout.block} nets {counts['signal_nets']}, unrouted {counts['unrouted_nets']}, "
          f"router violations {violations} ({listed} listed)")
    if counts["signal_nets"] == 0:
        layout.miss("no signal nets")
    if counts["unrouted_nets"] != 0 or counts["routed"] != 1:
        layout.miss(f"{counts['unrouted_nets']} unrouted nets")
    if violations != 0 or listed != 0:
        layout.miss(f"{max(violations, listed)} router DRC violations")


def check_finish(layout):
    # Read the flow's own counts, and the slew count that is shown but not judged
    text = layout.read(layout.reports / "6_finish.rpt")
    if text is None:
        return None
    counts = {}
    for key in ("max slew", "setup", "hold"):
        match = re.search(rf"^{key} violation count ([0-9]+)$", text, re.MULTILINE)
        if not match:
            layout.miss(f"no {key} violation count in 6_finish.rpt")
            continue
        counts[key] = int(match.group(1))
    for key in ("setup", "hold"):
        if counts.get(key):
            layout.miss(f"6_finish.rpt counts {counts[key]} {key} violations")
    return counts.get("max slew")


def main():
    parser = argparse.ArgumentParser(description="Sign-off check of one finished layout")
    parser.add_argument("work", type=Path, help="folder of the block's run")
    parser.add_argument("block")
    parser.add_argument("--constraints", type=Path, required=True, help="constraints of the run")
    parser.add_argument("--shared", type=Path, required=True, help="the shared constraints")
    parser.add_argument("--guide", type=Path, required=True, help="layout guide")
    arguments = parser.parse_args()
    layout = Layout(arguments.work, arguments.block)

    check_constraints(layout, arguments.constraints, arguments.shared, arguments.guide)
    report = read_signoff(layout)
    if report is not None:
        check_identity(layout, report)
        clock_ports = check_clocks(layout, report)
        check_ports(layout, report, clock_ports)
        check_corners(layout, report)
        check_extraction(layout, report)
        check_routing(layout, report)
    check_setup(layout)
    check_order(layout)
    slew = check_finish(layout)

    # Give the verdict with the constraints and the slew count
    slew_text = "unknown" if slew is None else slew
    notes = f"constraints {display(arguments.constraints)}, max slew violations {slew_text}"
    if layout.misses:
        print(f"pnr-check: FAIL {layout.block} ({notes}): {', '.join(layout.misses)}")
        sys.exit(1)
    print(f"pnr-check: PASS {layout.block} ({notes})")


if __name__ == "__main__":
    main()
