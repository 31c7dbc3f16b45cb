#!/usr/bin/env python3
"""Run the SymbiYosys proofs and report each one's result and depth."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import time


def read_tasks(sby_file):
    """Return the task names of an .sby file, or [None] when it has none."""
    tasks = []
    section = None
    for line in sby_file.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]")
            continue
        if section == "tasks" and line and not line.startswith("#"):
            tasks.append(line.split()[0])
    return tasks or [None]


def read_title(sby_file):
    first = sby_file.read_text().splitlines()[0]
    return first.lstrip("# ").strip()


def read_option(config, name):
    match = re.search(r"^%s\s+(\S+)" % name, config, re.MULTILINE)
    return match.group(1) if match else None


def stop_group(process):
    """End a process and everything it started."""
    for sig in (signal.SIGTERM, signal.SIGKILL):
        try:
            os.killpg(process.pid, sig)
        except ProcessLookupError:
            return
        try:
            process.wait(timeout=10)
            return
        except subprocess.TimeoutExpired:
            continue


def run_task(sby_file, task, build, timeout):
    name = sby_file.stem + ("_" + task if task else "")
    workdir = (build / name).resolve()
    command = ["sby", "-f", "-d", str(workdir), str(sby_file)]
    if task:
        command.append(task)

    # Run the proof in its own process group, keeping the tool's own log in its work folder
    start = time.monotonic()
    try:
        process = subprocess.Popen(command, cwd=sby_file.parent, stdout=subprocess.DEVNULL,
                                   stderr=subprocess.STDOUT, start_new_session=True)
    except OSError as error:
        return name, "ERROR", "sby did not start: %s" % error, time.monotonic() - start
    try:
        process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        # End the solvers with sby, because they would go on running after it
        stop_group(process)
        return name, "TIMEOUT", "no result within %d s" % timeout, time.monotonic() - start
    seconds = time.monotonic() - start

    # Take the verdict from the status file and the depth from the expanded config
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    config_file = workdir / "config.sby"
    config = config_file.read_text() if config_file.exists() else ""
    mode = read_option(config, "mode")
    depth = read_option(config, "depth")
    if status != "PASS":
        what = "see %s" % (workdir / "logfile.txt")
    elif mode == "prove":
        what = "unbounded, k-induction of depth %s" % depth
    elif mode == "bmc":
        what = "bounded, depth %s" % depth
    elif mode == "cover":
        what = "every cover reached within %s steps" % depth
    else:
        what = "mode %s, depth %s" % (mode, depth)
    return name, status, what, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="folder for the proof work folders")
    parser.add_argument("--timeout", type=int, default=600, help="seconds per proof task")
    parser.add_argument("--jobs", type=int, default=1, help="proof tasks run at once")
    parser.add_argument("sby", nargs="+", help=".sby files")
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    runs = []
    for path in args.sby:
        sby_file = pathlib.Path(path).resolve()
        title = read_title(sby_file)
        for task in read_tasks(sby_file):
            runs.append((sby_file, task, title))

    # Run the tasks, several at once when asked
    results = []
    total = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for sby_file, task, title in runs:
            label = sby_file.stem + (" " + task if task else "")
            print("formal: run %s (%s)" % (label, title), flush=True)
            futures[pool.submit(run_task, sby_file, task, build, args.timeout)] = title
        for future in concurrent.futures.as_completed(futures):
            name, status, what, seconds = future.result()
            print("formal: %s %s, %s, %.0f s" % (name, status, what, seconds), flush=True)
            results.append((name, status, futures[future], what, seconds))
    results.sort()

    # Summarize, failing on anything but a pass
    print("formal: summary")
    for name, status, title, what, seconds in results:
        print("  %-22s %-7s %6.0f s  %s (%s)" % (name, status, seconds, title, what))
    failed = [name for name, status, _, _, _ in results if status != "PASS"]
    print("formal: total %.0f s" % (time.monotonic() - total))
    if failed:
        print("FAIL: formal %s" % " ".join(failed))
        return 1
    print("PASS: formal, %d tasks" % len(results))
    return 0


if __name__ == "__main__":
    sys.exit(main())
