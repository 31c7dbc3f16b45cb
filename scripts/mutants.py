#!/usr/bin/env python3
"""Planted RTL faults: draw once, then run each against its test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

TABLE = "dv/mutants/table.tsv"
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault applied to a copy of",
    "# the RTL under the build folder, never to the product. Columns: id, unit, file,",
    "# line, class, test, old text, new text, status (active, equivalent: proof",
    "# and reason, waived: reason).",
]

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + 1", " - 1"),
    (" - 1", " + 1"),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|pop|push|ptr|count|credit|close|closed|phase|"
    r"seq|stall|busy|start|live|last|first|done|enable|en)\b|_valid|_ready|_ptr|_count|_reg\s*<=")


def run(command, cwd=None, timeout=None, env=None):
    # End the whole process group on a time-out, so that no simulator of a
    # hung copy is left running
    process = subprocess.Popen(command, cwd=cwd, shell=True, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True, env=env)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        raise
    return subprocess.CompletedProcess(command, process.returncode, output)


def candidate_lines(units, spans=None):
    lines = []
    for unit, files in units.items():
        for path in files:
            with open(path) as handle:
                for number, text in enumerate(handle, start=1):
                    # Keep to the line spans a units list gives for its file
                    if spans and (unit, path) in spans and not any(
                            first <= number <= last for first, last in spans[(unit, path)]):
                        continue
                    code = text.split("//")[0]
                    if not code.strip() or code.strip().startswith(("input", "output", "parameter",
                                                                     "localparam", "module", "wire",
                                                                     "reg ", "`", "/*", "*")):
                        continue
                    if any(old in code for old, _ in OPERATORS):
                        kind = "control" if CONTROL_WORDS.search(code) else "data"
                        lines.append((unit, path, number, kind, text.rstrip("\n")))
    return lines


def mutate(text):
    code, comment = (text.split("//", 1) + [""])[:2]
    for old, new in OPERATORS:
        if old in code:
            mutated = code.replace(old, new, 1)
            return mutated + (("//" + comment) if comment else "")
    return None


def read_units(path, spans=None):
    units = {}
    tests = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) >= 3 and not line.startswith("#"):
                units.setdefault(fields[0], []).append(fields[1])
                tests[fields[0]] = fields[2]

                # Read the optional line spans, such as 223-373,397-403
                if len(fields) >= 4 and spans is not None:
                    for span in fields[3].split(","):
                        first, last = span.split("-")
                        spans.setdefault((fields[0], fields[1]), []).append((int(first), int(last)))
    return units, tests


def draw(args):
    if os.path.exists(TABLE) and not args.add:
        sys.exit("FAIL: table exists; rows are only added with --add")
    spans = {}
    units, tests = read_units(args.units, spans)
    lines = candidate_lines(units, spans)
    if os.path.exists(TABLE):
        drawn = {(row["file"], row["old"]) for row in load_table()}
        lines = [entry for entry in lines if (entry[1], entry[4].strip()) not in drawn]
    print(f"mutants: {len(lines)} candidate lines in {len(units)} units")

    # Shuffle each class once with a fixed random source
    picked = []
    for kind in ("control", "data"):
        pool = [entry for entry in lines if entry[3] == kind]
        listing = "\n".join(f"{index}" for index in range(len(pool)))
        order = subprocess.run(["shuf", f"--random-source={args.source}"], input=listing,
                               stdout=subprocess.PIPE, text=True, check=True).stdout.split()
        picked += [pool[int(index)] for index in order[:args.count // 2]]

    existing = 0
    if os.path.exists(TABLE):
        existing = max((int(row["id"][1:]) for row in load_table()), default=0)
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "a") as handle:
        if existing == 0:
            handle.write("\n".join(HEADER) + "\n")
        for offset, (unit, path, number, kind, text) in enumerate(picked):
            new = mutate(text)
            row = [f"M{existing + offset + 1:02d}", unit, path, str(number), kind, tests[unit],
                   text.strip(), new.strip(), "active"]
            handle.write("\t".join(row) + "\n")
    print(f"mutants: wrote {len(picked)} rows to {TABLE}")


def load_table():
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            rows.append(dict(zip(["id", "unit", "file", "line", "kind", "test", "old", "new",
                                  "status"], fields)))
    return rows


def build_target(test):
    words = test.split("-")
    if words[0] == "unit":
        return f"build/unit/{words[1]}/{words[2]}/Vtb"
    return f"build/top_{words[1]}/Vtb_top"


def run_one(row, build, cache, timeout, keep):
    start = time.monotonic()
    work = os.path.join(build, "mutants", row["id"])
    statistics = os.path.abspath(f"{work}-ccache.log")
    shutil.rmtree(work, ignore_errors=True)
    if os.path.exists(statistics):
        os.remove(statistics)
    os.makedirs(work)
    for item in ("rtl", "dv", "syn", "scripts", "Makefile"):
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(work, item))
        else:
            shutil.copy(item, os.path.join(work, item))

    # Apply the fault to the copy
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        content = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(content) or content[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(content) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "error", "line is gone", 0
        index = matches[0]
    content[index] = content[index].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.write("\n".join(content))

    # Build through the shared compile cache. Loops stay rolled, because
    # Verilator's unrolling of the testbench loops takes most of the conversion
    # time of the configuration and top-level builds. Ungrouped C++ files keep
    # those that the fault leaves alone equal to the files of other copies.
    # A fault in the configuration unit or the top level changes the header of
    # the flattened root class, which every file includes, so those builds
    # keep Verilator's grouped files, which compile faster.
    copied = time.monotonic()
    environment = dict(cache, CCACHE_STATSLOG=statistics)
    flags = "--unroll-count 1"
    if not row["test"].startswith(("top-", "unit-config-")):
        flags += " --output-groups 0"
    make = f"make BUILD=build JOBS=2 SIM_OPT=-O0 SIM_FLAGS='{flags}'"
    try:
        build = run(f"{make} {build_target(row['test'])}", cwd=work, timeout=timeout, env=environment)
    except subprocess.TimeoutExpired:
        return "error", "build time-out", 0
    if build.returncode != 0:
        return "error", "does not build", 0

    # Run the catching test
    built = time.monotonic()
    try:
        test = run(f"{make} {row['test']}", cwd=work, timeout=timeout, env=environment)
    except subprocess.TimeoutExpired:
        return "error", "wall-clock time-out", built - copied
    detail = (f"{row['test']}; copy {copied - start:.1f} s, build {built - copied:.0f} s "
              f"({build_split(work, row['test'])}, {cache_counts(statistics)}), "
              f"test {time.monotonic() - built:.0f} s")
    if test.returncode == 0:
        return "survived", detail, built - copied
    failures = [line for line in test.stdout.splitlines() if line.startswith(("FAIL", "%Error", "ERROR"))]
    if not keep:
        shutil.rmtree(work, ignore_errors=True)
    return "killed", f"{detail}; {failures[0][:100] if failures else 'no failure line'}", built - copied


def cache_counts(statistics):
    # Count the compile cache's hits and misses of one copy
    with open(statistics) as handle:
        results = [line.strip() for line in handle]
    hits = sum(result in ("direct_cache_hit", "preprocessed_cache_hit") for result in results)
    return f"{hits} cache hits, {results.count('cache_miss')} misses"


def cache_environment(build):
    # Keep one compile cache in the build folder for every copy
    if not shutil.which("ccache"):
        sys.exit("FAIL: ccache is not installed")
    root = os.path.abspath(build)
    return dict(os.environ, OBJCACHE="ccache", CCACHE_DIR=os.path.join(root, "ccache"),
                CCACHE_BASEDIR=root, CCACHE_SLOPPINESS="pch_defines,time_macros")


def build_split(work, test):
    # Read Verilator's own split of its wall time
    log = os.path.join(work, os.path.dirname(build_target(test)), "build.log")
    with open(log) as handle:
        match = re.search(r"Walltime [\d.]+ s \(elab=([\d.]+), cvt=([\d.]+), bld=([\d.]+)\)", handle.read())
    if not match:
        return "no Verilator time"
    elab, convert, compile_ = (float(value) for value in match.groups())
    return f"verilate {elab + convert:.0f} s, C++ {compile_:.0f} s"


def run_all(args):
    rows = load_table()
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]
    enabled = set(args.units.split(",")) if args.units else set()
    print(f"mutants: {len(rows)} rows, units in CI: {', '.join(sorted(enabled)) or 'none'}")
    failures = 0

    # Report the rows that are not run
    active = []
    for row in rows:
        status = row["status"].split(":")[0]
        if row["unit"] not in enabled:
            print(f"mutants: {row['id']} {row['unit']} skipped (unit {row['unit']} not yet in CI)")
        elif status != "active":
            print(f"mutants: {row['id']} {row['unit']} {status} ({row['status'].split(': ', 1)[-1]})")
        else:
            active.append(row)

    # Build the first row of each test before the others, so that they find
    # the files their fault leaves unchanged in the compile cache. Tests with
    # more rows go first. Each copy builds with two jobs.
    followers = {}
    for row in active:
        followers.setdefault(row["test"], []).append(row)
    leaders = sorted((rows_of_test.pop(0) for rows_of_test in followers.values()),
                     key=lambda row: -len(followers[row["test"]]))
    ready = []
    cache = cache_environment(args.build)
    workers = max(1, args.jobs // 2)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        running = {}
        while leaders or ready or running:
            while len(running) < workers and (leaders or ready):
                row = leaders.pop(0) if leaders else ready.pop(0)[1]
                running[pool.submit(run_one, row, args.build, cache, args.timeout, args.keep)] = row
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                row = running.pop(future)
                status, detail, seconds = future.result()
                print(f"mutants: {row['id']} {row['unit']} {status} ({detail})", flush=True)
                failures += status != "killed"

                # Queue the other rows of a test behind the slowest builds
                ready += [(seconds, other) for other in followers.pop(row["test"], [])]
                ready.sort(key=lambda entry: -entry[0])
    if failures:
        print(f"FAIL: {failures} mutants survived or could not run")
        return 1
    print("PASS")
    return 0


def prove(args):
    rows = {row["id"]: row for row in load_table()}
    row = rows[args.id]
    work = os.path.join(args.build, "mutants", row["id"])
    os.makedirs(work, exist_ok=True)

    # Apply the fault at its own line
    with open(row["file"]) as handle:
        content = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(content) or content[index].strip() != row["old"]:
        sys.exit(f"FAIL: {row['id']} line is gone")
    content[index] = content[index].replace(row["old"], row["new"], 1)
    mutated = "\n".join(content)

    # A miter holds both copies, so the mutated module takes another name
    sby = os.path.join("dv", "mutants", f"{row['id']}.sby")
    if os.path.exists(sby):
        module = os.path.splitext(os.path.basename(row["file"]))[0]
        mutated, renamed = re.subn(rf"^module {module}\b", f"module {module}_mutant", mutated,
                                   count=1, flags=re.M)
        if renamed != 1:
            sys.exit(f"FAIL: {row['id']} has no module {module}")
        tool, script = "sby", sby
    else:
        tool, script = "eqy", os.path.join("dv", "mutants", f"{row['id']}.eqy")

    # Point the proof script at this build folder's copy of the mutated file
    with open(script) as handle:
        text = handle.read().replace("build/mutants/", os.path.join(args.build, "mutants", ""))
    local = os.path.join(work, os.path.basename(script))
    with open(local, "w") as handle:
        handle.write(text)
    command = f"{tool} -f {local} -d {os.path.join(args.build, tool, row['id'])}"
    with open(os.path.join(work, os.path.basename(row["file"])), "w") as handle:
        handle.write(mutated)

    print(f"mutants: proving {row['id']} with {tool}", flush=True)
    try:
        result = run(command, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        print(f"FAIL: {row['id']} proof time-out")
        return 1
    print(result.stdout[-2000:])
    if result.returncode != 0 or "DONE (PASS" not in result.stdout:
        print(f"FAIL: {row['id']} not proved equivalent")
        return 1
    print("PASS")
    return 0


def check(args):
    rows = load_table()

    # Find each row's old text at its line
    failures = 0
    for row in rows:
        with open(row["file"]) as handle:
            content = handle.read().split("\n")
        index = int(row["line"]) - 1
        if index >= len(content) or content[index].strip() != row["old"]:
            print(f"mutants: {row['id']} old text is not at {row['file']}:{row['line']}")
            failures += 1

    # Count the rows by status and class
    counts = {}
    for row in rows:
        key = (row["status"].split(":")[0], row["kind"])
        counts[key] = counts.get(key, 0) + 1
    for (status, kind), count in sorted(counts.items()):
        print(f"mutants: {count} {status} {kind} rows")
    if failures:
        print(f"FAIL: {failures} rows not at their lines")
        return 1
    print(f"PASS: {len(rows)} rows at their lines")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--units", required=True)
    draw_parser.add_argument("--source", required=True)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--add", action="store_true")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="parallel build jobs")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--only", default="")
    run_parser.add_argument("--build", default="build")
    run_parser.add_argument("--keep", action="store_true", help="keep the copies of killed rows")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("id")
    prove_parser.add_argument("--timeout", type=int, default=900)
    prove_parser.add_argument("--build", default="build")
    sub.add_parser("check")
    args = parser.parse_args()
    if args.command == "check":
        return check(args)
    if args.command == "prove":
        return prove(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run_all(args)


if __name__ == "__main__":
    sys.exit(main())
