#!/usr/bin/env python3
"""RTL coverage from the Verilator data of the coverage runs."""

import argparse
import collections
import os
import re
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


def read_plan(path):
    """Cover points named in the test plan, each with the builds that must hit it."""
    pattern = re.compile(r"^``(c_\w+)``\s+(both|large|small)\s")
    plan = collections.OrderedDict()
    with open(path) as document:
        for text in document:
            match = pattern.match(text)
            if match:
                name, builds = match.groups()
                plan[name] = ("large", "small") if builds == "both" else (builds,)
    if not plan:
        fail(f"{path}: no cover points in the test plan")
    return plan


def read_known_missed(path):
    """Cover points that no test reaches yet, by build, each with its reason."""
    known = {}
    with open(path) as listing:
        for number, text in enumerate(listing, 1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != 3 or fields[1] not in ("large", "small") or not fields[2].strip():
                fail(f"{path}:{number}: unparsed line")
            known[(fields[0], fields[1])] = fields[2]
    return known


def build_of(path):
    match = re.search(r"/unit/[^/]+/(large|small)/|/top_(large|small|reduced)/", path)
    if not match:
        fail(f"{path}: build not found in the path")
    return match.group(1) or match.group(2)


def testbench_of(path):
    folder = os.path.dirname(path)
    if "/top_" in path:
        return os.path.join(os.path.dirname(folder), "Vtb_top")
    return os.path.join(folder, "Vtb")


def newest_source(path):
    """Newest file that the testbench of a data file is built from."""
    match = re.search(r"/unit/([^/]+)/", path)
    folders = ["rtl", "dv/checkers", f"dv/unit/{match.group(1)}"] if match else ["rtl", "dv/checkers", "dv/tb"]
    newest = (0.0, "")
    for folder in folders:
        for root, _, names in os.walk(folder):
            for name in names:
                if not name.endswith((".pyc", "~")):
                    newest = max(newest, (os.path.getmtime(os.path.join(root, name)), os.path.join(root, name)))
    return newest


def line_range(point):
    numbers = []
    for span in point.get("S", point["l"]).split(","):
        first, _, last = span.partition("-")
        numbers += range(int(first), int(last or first) + 1)
    return numbers


def percent(hit, total):
    return f"{100.0 * hit / total:6.2f}%" if total else "     -"


def add_points(sums, path):
    for point in read_points(path):
        key = (point["f"], int(point["l"]), point.get("n", ""), point["t"], point.get("o", ""))
        if key not in sums:
            sums[key] = dict(point)
        else:
            sums[key]["count"] += point["count"]


def score(sums, exclusions, used):
    """Line and branch counts per RTL file, missed points and cover point hits."""
    line_counts = collections.defaultdict(lambda: collections.defaultdict(list))
    branches = collections.defaultdict(lambda: [0, 0])
    excluded = collections.Counter()
    missed = []
    cover = collections.Counter()
    for (name, line, _, kind, comment), point in sums.items():
        if kind == "user":
            cover[comment] += point["count"]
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
    files = {}
    for name in sorted(set(line_counts) | set(branches) | set(excluded)):
        lines = line_counts[name]
        lines_hit = sum(1 for counts in lines.values() if min(counts) > 0)
        for number, counts in sorted(lines.items()):
            if min(counts) == 0:
                missed.append(f"{name}:{number}: line")
        files[name] = (lines_hit, len(lines), branches[name][0], branches[name][1], excluded[name])
    return files, sorted(missed), cover


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="coverage build folder")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="document whose test plan names the cover points")
    parser.add_argument("--known-missed", required=True,
                        help="cover points that no test reaches yet, each with its reason")
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("data", nargs="+", help="data file of every run")
    args = parser.parse_args()

    # Check that every run left data newer than its testbench, and every
    # testbench newer than its sources
    print(f"coverage: {len(args.data)} runs expected")
    problems = []
    for path in args.data:
        testbench = testbench_of(path)
        if not os.path.exists(path):
            problems.append(f"{path}: missing, run make test COVERAGE=1")
        elif not os.path.exists(testbench):
            problems.append(f"{path}: no testbench {testbench}")
        elif os.path.getmtime(path) < os.path.getmtime(testbench):
            problems.append(f"{path}: older than {testbench}")
        else:
            source_time, source = newest_source(path)
            if os.path.getmtime(testbench) < source_time:
                problems.append(f"{testbench}: older than {source}")
    for problem in problems:
        print(f"coverage: {problem}")
    if problems:
        fail(f"{len(problems)} of {len(args.data)} runs without fresh data")

    # Sum every point over instances and runs, per build and in total
    builds = collections.OrderedDict((("large", {}), ("small", {}), ("reduced", {}), ("all builds", {})))
    for path in args.data:
        add_points(builds[build_of(path)], path)
        add_points(builds["all builds"], path)
    exclusions = read_exclusions(args.exclusions)
    plan = read_plan(args.plan)
    known = read_known_missed(args.known_missed)
    for name, build in known:
        if name not in plan:
            fail(f"{args.known_missed}: {name} is not a cover point of the test plan")
    notes = []
    used = set()
    results = {name: score(sums, exclusions, used) for name, sums in builds.items()}
    for name, first, last, reason in exclusions:
        if (name, first, last, reason) not in used:
            fail(f"exclusion {name}:{first}-{last} matches no point")

    # Annotate the sources from the merged data
    merged = os.path.join(args.dir, "merged.dat")
    annotated = os.path.join(args.dir, "annotated")
    print("coverage: merge and annotate")
    subprocess.run(["verilator_coverage", "--write", merged] + args.data, check=True)
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(
        ["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged],
        check=True,
        stdout=subprocess.DEVNULL,
    )

    # Tabulate lines and branches of every RTL file over every build
    report = [
        "Coverage of the RTL under rtl/ over the runs of make test COVERAGE=1. Testbench,",
        "checkers and models are not counted.",
        "",
        f"{'File':32} {'Lines':>13} {'':7} {'Branches':>13} {'':7} {'Excluded':>8}",
    ]
    files = results["all builds"][0]
    for name, (lines_hit, lines, branches_hit, branches, excluded) in files.items():
        report.append(
            f"{name:32} {lines_hit:6}/{lines:<6} {percent(lines_hit, lines)} "
            f"{branches_hit:6}/{branches:<6} {percent(branches_hit, branches)} {excluded:8}"
        )
    failures = []
    report.append("")
    for build, (build_files, _, _) in results.items():
        total = [sum(values[index] for values in build_files.values()) for index in range(5)]
        line_percent = 100.0 * total[0] / max(total[1], 1)
        branch_percent = 100.0 * total[2] / max(total[3], 1)
        report.append(
            f"{'Total, ' + build:32} {total[0]:6}/{total[1]:<6} {percent(total[0], total[1])} "
            f"{total[2]:6}/{total[3]:<6} {percent(total[2], total[3])} {total[4]:8}"
        )
        # Hold the reduced build, run by two top-level tests, to no limit of its own
        if not total[1] or not total[3]:
            failures.append(f"no RTL lines or branches in the {build} data")
        elif build == "reduced":
            notes.append(f"reduced: lines {line_percent:.2f}%, branches {branch_percent:.2f}%, no limit")
        elif line_percent < args.limit or branch_percent < args.limit:
            failures.append(
                f"{build}: lines {line_percent:.2f}%, branches {branch_percent:.2f}%, below {args.limit:.0f}%"
            )

    # Cover points of the test plan in each build, then the other cover statements
    report += ["", f"{'Cover point':36} {'Large':>10} {'Small':>10} {'Reduced':>10}"]
    for name, needed in plan.items():
        hits = [results[build][2].get(name) for build in ("large", "small")]
        cells = []
        for build, count in zip(("large", "small"), hits):
            if build not in needed:
                cells.append(f"({count or 0})")
                continue
            cells.append("absent" if count is None else str(count))
            if (name, build) in known:
                if count:
                    notes.append(f"cover point {name} is listed as missed but was hit in the {build} build")
                else:
                    notes.append(f"cover point {name} not hit in the {build} build (known: {known[(name, build)]})")
                continue
            if not count:
                failures.append(f"cover point {name} not hit in the {build} build")
        reduced = f"({results['reduced'][2].get(name, 0)})"
        report.append(f"{name:36} {cells[0]:>10} {cells[1]:>10} {reduced:>10}")
    others = sorted(set(results["all builds"][2]) - set(plan))
    for name in others:
        hits = [results[build][2].get(name, 0) for build in ("large", "small", "reduced")]
        report.append(f"{name + ' (not in the plan)':36} {hits[0]:>10} {hits[1]:>10} {hits[2]:>10}")

    with open(os.path.join(args.dir, "report.txt"), "w") as out:
        out.write("\n".join(report) + "\n")
    with open(os.path.join(args.dir, "missed.txt"), "w") as out:
        for build in ("large", "small", "reduced"):
            out.write("".join(f"{build} {point}\n" for point in results[build][1]))
    print("\n".join(report))
    print(f"coverage: missed points in {os.path.join(args.dir, 'missed.txt')}")

    # Judge the totals and the cover points
    for note in notes:
        print(f"coverage: {note}")
    for failure in failures:
        print(f"coverage: {failure}")
    if failures:
        fail(f"{len(failures)} limits or cover points unmet")
    print("PASS: coverage")


if __name__ == "__main__":
    main()
