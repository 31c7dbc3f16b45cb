#!/usr/bin/env python3
"""RTL coverage from the Verilator data of the coverage runs."""

import argparse
import collections
import glob
import os
import shutil
import subprocess
import sys

RTL_PREFIX = "rtl/"


def fail(message):
    print(f"FAIL: coverage: {message}")
    sys.exit(1)


def read_points(path):
    points = []
    with open(path) as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            if not text.startswith("C '") or text.count("'") != 2:
                fail(f"{path}:{number}: unparsed line")
            _, key, count = text.split("'")
            fields = {}
            for item in key.split("\x01"):
                if item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            if "f" not in fields or "l" not in fields or "t" not in fields:
                fail(f"{path}:{number}: point without file, line or type")
            fields["count"] = int(count)
            points.append(fields)
    return points


def read_exclusions(path):
    exclusions = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) != 4 or not columns[3].strip():
                fail(f"{path}:{number}: expected file, lines, source text and reason")
            name, lines, excerpt, reason = columns
            try:
                first, _, last = lines.partition("-")
                first, last = int(first), int(last or first)
                with open(name) as source:
                    source_line = source.read().split("\n")[first - 1]
            except (OSError, ValueError, IndexError):
                fail(f"{path}:{number}: no line {lines} in {name}")
            if excerpt.strip() not in source_line:
                fail(f"{path}:{number}: {name}:{first} no longer holds '{excerpt.strip()}'")
            exclusions.append((name, first, last, reason))
    return exclusions


def find_exclusion(exclusions, name, line):
    for exclusion in exclusions:
        if exclusion[0] == name and exclusion[1] <= line <= exclusion[2]:
            return exclusion
    return None


def line_range(point):
    numbers = []
    for span in point.get("S", point["l"]).split(","):
        first, _, last = span.partition("-")
        numbers += range(int(first), int(last or first) + 1)
    return numbers


def percent(hit, total):
    return f"{100.0 * hit / total:6.2f}%" if total else "     -"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="coverage build folder")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--runs", type=int, help="number of data files expected")
    args = parser.parse_args()

    # Collect the data files of the runs
    files = sorted(
        path
        for path in glob.glob(os.path.join(args.dir, "**", "coverage*.dat"), recursive=True)
        if not path.endswith("__verFiles.dat")
    )
    print(f"coverage: {len(files)} data files under {args.dir}")
    if not files:
        fail("no coverage data")
    if args.runs is not None and len(files) != args.runs:
        fail(f"{len(files)} data files, expected one per run ({args.runs})")

    # Merge and annotate with verilator_coverage
    merged = os.path.join(args.dir, "merged.dat")
    annotated = os.path.join(args.dir, "annotated")
    print("coverage: merge")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True)
    print(f"coverage: annotate into {annotated}")
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(
        ["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged],
        check=True,
        stdout=subprocess.DEVNULL,
    )

    # Sum every point over instances and builds
    exclusions = read_exclusions(args.exclusions)
    used = set()
    sums = collections.OrderedDict()
    for point in read_points(merged):
        key = (point["f"], int(point["l"]), point.get("n", ""), point["t"], point.get("o", ""))
        if key not in sums:
            sums[key] = dict(point)
        else:
            sums[key]["count"] += point["count"]

    # Score lines and branches of the RTL
    line_counts = collections.defaultdict(lambda: collections.defaultdict(list))
    branches = collections.defaultdict(lambda: [0, 0])
    excluded = collections.Counter()
    missed = []
    cover_points = []
    for (name, line, _, kind, comment), point in sums.items():
        if kind == "user":
            cover_points.append(point)
            continue
        if not name.startswith(RTL_PREFIX):
            continue
        exclusion = find_exclusion(exclusions, name, line)
        if exclusion:
            used.add(exclusion)
            excluded[name] += 1
            continue
        if kind == "line":
            for number in line_range(point):
                line_counts[name][number].append(point["count"])
        elif kind == "branch":
            branches[name][1] += 1
            if point["count"]:
                branches[name][0] += 1
            else:
                missed.append(f"{name}:{line}: branch {comment}")
        else:
            fail(f"{name}:{line}: point of unknown type {kind}")
    for name, first, last, _ in exclusions:
        if (name, first, last, _) not in used:
            fail(f"exclusion {name}:{first}-{last} matches no point")

    names = sorted(set(line_counts) | set(branches) | set(excluded))
    report = [
        "Coverage of the RTL under rtl/ over the runs of make test. Testbench,",
        "checkers and models are not counted.",
        "",
        f"{'File':28} {'Lines':>13} {'':7} {'Branches':>13} {'':7} {'Excluded':>8}",
    ]
    total = [0, 0, 0, 0]
    for name in names:
        lines = line_counts[name]
        lines_hit = sum(1 for counts in lines.values() if min(counts) > 0)
        for number, counts in sorted(lines.items()):
            if min(counts) == 0:
                missed.append(f"{name}:{number}: line")
        branches_hit, branches_total = branches[name]
        total = [a + b for a, b in zip(total, [lines_hit, len(lines), branches_hit, branches_total])]
        report.append(
            f"{name:28} {lines_hit:6}/{len(lines):<6} {percent(lines_hit, len(lines))} "
            f"{branches_hit:6}/{branches_total:<6} {percent(branches_hit, branches_total)} {excluded[name]:8}"
        )
    report.append(
        f"{'Total':28} {total[0]:6}/{total[1]:<6} {percent(total[0], total[1])} "
        f"{total[2]:6}/{total[3]:<6} {percent(total[2], total[3])} {sum(excluded.values()):8}"
    )

    # Report the cover statements of the testbench and checkers
    report += ["", "Cover points (hits summed over instances):"]
    groups = collections.OrderedDict()
    for point in cover_points:
        key = (point["f"], int(point["l"]), point.get("o", ""))
        groups.setdefault(key, []).append(point["count"])
    unhit = 0
    for (name, line, comment), counts in sorted(groups.items()):
        report.append(
            f"  {name}:{line} {comment}: {sum(counts)} hits, {sum(1 for c in counts if c)} of {len(counts)} instances"
        )
        if not sum(counts):
            unhit += 1
    if not groups:
        report.append("  none")

    with open(os.path.join(args.dir, "report.txt"), "w") as out:
        out.write("\n".join(report) + "\n")
    with open(os.path.join(args.dir, "missed.txt"), "w") as out:
        out.write("\n".join(sorted(missed)) + "\n")
    print("\n".join(report))
    print(f"coverage: missed points in {os.path.join(args.dir, 'missed.txt')}")

    # Judge the totals
    line_percent = 100.0 * total[0] / max(total[1], 1)
    branch_percent = 100.0 * total[2] / max(total[3], 1)
    if not total[1] or not total[3]:
        fail("no RTL lines or branches in the data")
    if line_percent < args.limit or branch_percent < args.limit:
        fail(f"lines {line_percent:.2f}%, branches {branch_percent:.2f}%, below {args.limit:.0f}%")
    if unhit:
        fail(f"{unhit} cover points never hit")
    print(f"PASS: coverage lines {line_percent:.2f}%, branches {branch_percent:.2f}%")


if __name__ == "__main__":
    main()
