#!/usr/bin/env python3
"""Layout sign-off check of the flow's reports"""

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

# Figures of the requirements and of the port budgets in syn/constraints.sdc
PERIOD_MAX = 2778
UNCERTAINTY_MIN = {"setup": 50, "hold": 20}
DELAY_SHARE = {("input", "max"): 0.40, ("input", "min"): 0.02,
               ("output", "max"): 0.40, ("output", "min"): -0.02}
CLOCK_NAME = "clk"

# A slack this large means that no path was timed
SLACK_UNTIMED = 1000000


def check_size(args):
    """Fail when the synthesized design is above the cell limit."""
    path = Path(args.work) / "reports" / "asap7" / args.design / "base" / "synth_stat.txt"
    if not path.is_file():
        print(f"pnr-check: FAIL missing {path}")
        return 1
    print(f"pnr-check: reading {path}")

    # Sum the local cell counts of each unit instance
    units = Counter()
    total = None
    module = None
    hierarchy = False
    for line in path.read_text(errors="replace").splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            module = header.group(1)
            hierarchy = module == "design hierarchy"
            continue
        count = re.match(r"^\s*(\d+)\s+\S+\s+cells$", line)
        if count is None or module is None:
            continue
        if hierarchy:
            total = int(count.group(1))
        else:
            path_name = module.split("$", 1)[1] if "$" in module else module
            units[".".join(path_name.split(".")[:2])] += int(count.group(1))
        module = None
    # A design without kept submodules has no hierarchy section
    if total is None and len(units) == 1:
        total = sum(units.values())
    if total is None:
        print("pnr-check: FAIL no design hierarchy total in the synthesis statistics")
        return 1

    for unit, cells in units.most_common():
        print(f"pnr-check: {cells:9d} cells in {unit}")
    print(f"pnr-check: {total} cells after synthesis, limit {args.limit}")
    if total > args.limit:
        if args.warn:
            print(f"pnr-check: WARN {total} cells is above the limit of {args.limit}, laid out at this size")
            return 0
        print(f"pnr-check: FAIL {total} cells is above the limit of {args.limit}")
        return 1
    print("pnr-check: size PASS")
    return 0


def check_signoff(args):
    """Fail on a missing report, an unrouted net, a DRC violation or negative slack."""
    work = Path(args.work)
    logs = work / "logs" / "asap7" / args.design / "base"
    reports = work / "reports" / "asap7" / args.design / "base"
    failures = []

    def fail(message):
        print(f"pnr-check: FAIL {message}")
        failures.append(message)

    def read(path):
        if not path.is_file():
            fail(f"missing {path}")
            return None
        print(f"pnr-check: reading {path}")
        return path.read_text(errors="replace")

    # Read the layout report
    text = read(Path(args.report))
    sections = {}
    if text is not None:
        current = None
        for line in text.splitlines():
            if not line.strip():
                current = None
            elif current is None:
                current = line
                sections.setdefault(current, [])
            else:
                sections[current].append(line)
        required = ["Cells", "Routing", "Port delays", "Constraint checks", "Timing", "Path details"]
        required += [f"Worst {check} endpoints at {corner}" for corner in CORNERS for check in CHECKS]
        for name in required:
            if name not in sections:
                fail(f"report section '{name}' missing")

    # Print the cell figures
    for line in sections.get("Cells", []):
        print(f"pnr-check: {line}")
    cell_text = "\n".join(sections.get("Cells", []))
    cells = {}
    for name, pattern in (("cells", r"^cells (\d+)$"), ("area", r"^cell area ([\d.]+) um2$")):
        match = re.search(pattern, cell_text, re.M)
        if match is None:
            fail(f"no {name} figure in the report")
        else:
            cells[name] = match.group(1)

    # Count unrouted nets
    routing = "\n".join(sections.get("Routing", []))
    match = re.search(r"^unrouted nets (\d+)$", routing, re.M)
    if match is None:
        fail("no unrouted net count in the report")
    else:
        print(f"pnr-check: {match.group(1)} unrouted nets")
        if int(match.group(1)) != 0:
            fail(f"{match.group(1)} nets unrouted")

    # Require the clock period and a minimum and a maximum delay of the
    # port budget on every port but the clock
    delays = sections.get("Port delays", [])
    delay_text = "\n".join(delays)
    period = None
    match = re.search(r"^clock period (\d+) ps$", delay_text, re.M)
    if match is None:
        fail("no clock period in the report")
    else:
        period = int(match.group(1))
        print(f"pnr-check: clock period {period} ps")
        if period > PERIOD_MAX:
            fail(f"clock period {period} ps, longer than {PERIOD_MAX} ps")
        if args.period is not None and period != args.period:
            fail(f"clock period {period} ps, the constraints give {args.period} ps")
    ports = re.search(r"^checked ports (\d+)$", delay_text, re.M)
    missing = re.search(r"^missing port delays (\d+)$", delay_text, re.M)
    if ports is None or missing is None:
        fail("no port delay count in the report")
    else:
        print(f"pnr-check: {ports.group(1)} ports, {missing.group(1)} port delays missing")
        if int(ports.group(1)) == 0:
            fail("no port with delays")
        if int(missing.group(1)) != 0:
            fail(f"{missing.group(1)} port delays missing")
    for line in delays:
        if re.match(r"^(clock period|checked ports|missing) ", line):
            continue
        match = re.match(r"^(input|output) (min|max) delay (-?\d+) ps against (\S+) on (\d+) ports$", line)
        if match is None:
            fail(f"port delay line not understood: {line}")
            continue
        kind, min_max, value, clock, count = match.groups()
        print(f"pnr-check: {kind} {min_max} delay {value} ps on {count} ports")
        if clock != CLOCK_NAME:
            fail(f"{kind} {min_max} delay against {clock}, not {CLOCK_NAME}")
        if period is not None and int(value) != round(DELAY_SHARE[(kind, min_max)] * period):
            fail(f"{kind} {min_max} delay {value} ps is not "
                 f"{DELAY_SHARE[(kind, min_max)]:.0%} of the period")

    # Require clean constraint checks
    constraint_lines = sections.get("Constraint checks", [])
    if constraint_lines != ["constraint checks clean"]:
        fail("constraint checks not clean: " + " / ".join(constraint_lines[:5]))
    else:
        print("pnr-check: constraint checks clean")

    # Read the slack of each corner and check
    timing = {}
    for line in sections.get("Timing", [])[1:]:
        fields = line.split()
        if len(fields) != 5 or fields[0] not in CORNERS or fields[1] not in CHECKS:
            fail(f"timing line not understood: {line}")
            continue
        corner, check, worst, total, failing = fields
        timing[(corner, check)] = (int(worst), int(total), int(failing))
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in timing:
                fail(f"no {check} slack at {corner}")
                continue
            worst, total, failing = timing[(corner, check)]
            print(f"pnr-check: {corner} {check} worst {worst} ps, total {total} ps, "
                  f"{failing} endpoints failing")
            if worst < 0 or total < 0 or failing:
                fail(f"negative {check} slack at {corner}")
            if worst >= SLACK_UNTIMED:
                fail(f"no {check} path timed at {corner}")

    # Count the router's violations
    drc_count = None
    route_log = read(logs / "5_2_route.log")
    if route_log is not None:
        counts = re.findall(r"Number of violations = (\d+)", route_log)
        if not counts:
            fail("no violation count in the detailed route log")
        else:
            print(f"pnr-check: {counts[-1]} violations after the last detailed route iteration")
            if int(counts[-1]) != 0:
                fail(f"{counts[-1]} detailed route violations")
    drc = read(reports / "5_route_drc.rpt")
    if drc is not None:
        entries = len(re.findall(r"^\s*violation type", drc, re.M))
        print(f"pnr-check: {entries} entries in the route DRC report")
        drc_count = entries
        if entries:
            fail(f"{entries} entries in the route DRC report")

    # Require the clock uncertainty of the constraints in the final SDC
    results = work / "results" / "asap7" / args.design / "base"
    sdc = read(results / "6_final.sdc")
    if sdc is not None:
        for check in CHECKS:
            match = re.search(rf"^set_clock_uncertainty -{check} ([\d.]+) ", sdc, re.M)
            if match is None:
                fail(f"no {check} clock uncertainty in the final SDC")
            else:
                print(f"pnr-check: {check} clock uncertainty {float(match.group(1)):.0f} ps")
                if float(match.group(1)) < UNCERTAINTY_MIN[check]:
                    fail(f"{check} clock uncertainty below {UNCERTAINTY_MIN[check]} ps")

    # The final report step must have finished
    read(logs / "6_report.log")

    if args.summary:
        write_summary(args, cells, timing, drc_count, failures)
    if failures:
        print(f"pnr-check: FAIL ({len(failures)} problems)")
        return 1
    print("pnr-check: PASS")
    return 0


def write_summary(args, cells, timing, drc_count, failures):
    """Replace the unit's row of the summary table."""
    columns = ["unit", "cells", "area_um2"]
    columns += [f"{corner}_{check}_ps" for corner in CORNERS for check in CHECKS]
    columns += ["drc", "result"]
    row = [args.unit or args.design, cells.get("cells", "-"), cells.get("area", "-")]
    for corner in CORNERS:
        for check in CHECKS:
            row.append(str(timing[(corner, check)][0]) if (corner, check) in timing else "-")
    row.append("-" if drc_count is None else str(drc_count))
    row.append("FAIL" if failures else "PASS")

    # Keep the other units' rows in their order
    path = Path(args.summary)
    rows = []
    if path.is_file():
        rows = [line.split() for line in path.read_text().splitlines()[1:] if line.strip()]
    rows = [old for old in rows if old[0] != row[0]] + [row]
    widths = [max(len(str(item[index])) for item in rows + [columns]) for index in range(len(columns))]
    lines = ["  ".join(f"{item:>{widths[index]}}" if index else f"{item:<{widths[index]}}"
                       for index, item in enumerate(entry)) for entry in [columns] + rows]
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(lines) + "\n")
    print(f"pnr-check: summary row {'  '.join(row)}")
    print(f"pnr-check: wrote {path}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("size", "signoff"))
    parser.add_argument("--work", required=True, help="flow work folder")
    parser.add_argument("--design", required=True, help="design nickname")
    parser.add_argument("--report", help="layout report of syn/pnr_report.tcl")
    parser.add_argument("--limit", type=int, default=40000, help="most cells after synthesis")
    parser.add_argument("--warn", action="store_true", help="warn instead of failing above the limit")
    parser.add_argument("--period", type=int, help="clock period of the constraints in ps")
    parser.add_argument("--unit", help="unit name of the summary row")
    parser.add_argument("--summary", help="summary table with one row per unit")
    args = parser.parse_args()
    if args.step == "size":
        return check_size(args)
    if args.report is None:
        parser.error("signoff needs --report")
    return check_signoff(args)


if __name__ == "__main__":
    sys.exit(main())
