#!/usr/bin/env python3
# =============================================================================
# coverage.py : line and branch coverage of the RTL over every test
# =============================================================================
"""Build every testbench with coverage, run every test once in Verilator,
merge the counts and report line and branch coverage of rtl/ per unit.
Lines listed in dv/coverage_exclusions.txt (file:line reason) are left out.
Exits non-zero below the goal."""

import argparse
import collections
import concurrent.futures
import glob
import os
import subprocess
import sys

GOAL = 90.0


def make(args, log):
    with open(log, "w") as handle:
        return subprocess.run(["make", "--no-print-directory", *args], stdout=handle,
                              stderr=subprocess.STDOUT, check=False).returncode


def run_test(test, build):
    tb, _, case = test.partition(":")
    tag = (tb + ("_" + case if case else "")).replace("/", "_")
    rundir = os.path.join(build, "runs", tag)
    log = os.path.join(build, "logs", tag + ".log")
    base = ["TB=" + tb, "BUILD=" + os.path.join(build, "shared"), "RUNDIR=" + rundir, "COV=1"]
    if case:
        args = ["sim-top", "CASE=" + case, "TOP_SIM=sim-run", *base,
                "TOP_PROG_DIR=" + os.path.join(rundir, "progs")]
    else:
        args = ["sim-run", *base]
    status = make(args, log)
    return test, status, os.path.join(rundir, "coverage.dat")


def load_exclusions(path):
    excluded = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.split("#")[0].strip()
            if not line:
                continue
            where, _, reason = line.partition(" ")
            if not reason.strip():
                print(f"exclusion without a reason: {where}")
                sys.exit(1)
            name, _, number = where.rpartition(":")
            excluded[(name, int(number))] = reason.strip()
    return excluded


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    build = os.path.normpath(args.build)
    os.makedirs(os.path.join(build, "logs"), exist_ok=True)

    benches = sorted({t.partition(":")[0] for t in args.tests})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        codes = list(pool.map(lambda tb: make(
            ["sim-build", "TB=" + tb, "BUILD=" + os.path.join(build, "shared"), "COV=1"],
            os.path.join(build, "logs", tb.replace("/", "_") + "_build.log")), benches))
    failed_builds = [tb for tb, code in zip(benches, codes) if code]
    if failed_builds:
        print("coverage build failed: " + " ".join(failed_builds))
        return 1

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = list(pool.map(lambda t: run_test(t, build), args.tests))
    data = [dat for _test, _status, dat in runs if os.path.exists(dat)]
    missing = [test for test, _status, dat in runs if not os.path.exists(dat)]
    if missing:
        print("no coverage data from: " + " ".join(missing))
        return 1

    info = os.path.join(build, "merged.info")
    subprocess.run(["verilator_coverage", "--write-info", info, *data], check=True)

    excluded = load_exclusions(args.exclusions)
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    for record in open(info):
        record = record.strip()
        if record.startswith("SF:"):
            current = os.path.relpath(record[3:]) if record[3:].startswith("/") else record[3:]
        elif current is None or not current.startswith("rtl/") or \
                current.startswith("rtl/common/macros"):
            continue
        elif record.startswith("DA:"):
            number, count = record[3:].split(",")[:2]
            key = int(number)
            if (current, key) in excluded:
                continue
            lines[current][key] = max(lines[current].get(key, 0), int(count))
        elif record.startswith("BRDA:"):
            number, block, branch, count = record[5:].split(",")
            if (current, int(number)) in excluded:
                continue
            key = (int(number), block, branch)
            hits = 0 if count == "-" else int(count)
            branches[current][key] = max(branches[current].get(key, 0), hits)

    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for name in set(lines) | set(branches):
        unit = name.split("/")[1]
        units[unit][0] += sum(1 for c in lines[name].values() if c)
        units[unit][1] += len(lines[name])
        units[unit][2] += sum(1 for c in branches[name].values() if c)
        units[unit][3] += len(branches[name])

    totals = [0, 0, 0, 0]
    print(f"{'unit':<10} {'lines':>16} {'branches':>16}")
    for unit in sorted(units):
        hit_l, all_l, hit_b, all_b = units[unit]
        totals = [a + b for a, b in zip(totals, units[unit])]
        print(f"{unit:<10} {hit_l:>6}/{all_l:<6} {100.0 * hit_l / max(all_l, 1):5.1f}% "
              f"{hit_b:>6}/{all_b:<6} {100.0 * hit_b / max(all_b, 1):5.1f}%")
    line_pct = 100.0 * totals[0] / max(totals[1], 1)
    branch_pct = 100.0 * totals[2] / max(totals[3], 1)
    print(f"{'all':<10} {totals[0]:>6}/{totals[1]:<6} {line_pct:5.1f}% "
          f"{totals[2]:>6}/{totals[3]:<6} {branch_pct:5.1f}%")
    print(f"{len(excluded)} line(s) excluded, each with its reason in {args.exclusions}")

    ok = line_pct >= GOAL and branch_pct >= GOAL
    print(f"goal {GOAL:.0f}% of lines and branches: {'met' if ok else 'NOT MET'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
