#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and cover point coverage over every test
# =============================================================================
"""Merges the coverage data that make test leaves in its build folder: one
Verilator run of every test at seed 1, on models built with coverage. A test
whose data is missing, or older than its model or its program, is run again
here first, and a model older than any of its sources is built again. Reports
line and branch coverage of rtl/ per unit and every cover point of the
verification plan with the tests that hit it. The exclusions of
dv/coverage_exclusions.txt name a function or the text of a line, never a
line number, so they follow the RTL as it moves. Exits non-zero when a build
or a test that is not a known failure fails, when a test writes no coverage
data, below the goal of lines or branches, when a cover point is not hit, or
when an exclusion matches no counted line."""

import argparse
import collections
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

import run_tests

GOAL = 90.0
# cover points of the verification plan: the bound modules and tb_top
PLAN_FILES = ("dv/cover/", "dv/top/tb_top.sv")
TIMEOUT = 3600
# a top-level program is made from these
PROGRAM_SOURCES = ("dv/asm/*.py", "dv/tests/cases/*")


def mtime(path):
    return os.path.getmtime(path) if os.path.exists(path) else None


def model_current(tb, shared):
    """True when the coverage model of tb is newer than every file that
    Verilator read to build it."""
    top = os.path.basename(tb)
    folder = os.path.join(shared, "vl", top)
    built = mtime(os.path.join(folder, "V" + top))
    depend = os.path.join(folder, "V" + top + "__ver.d")
    command = os.path.join(folder, "V" + top + "__verFiles.dat")
    if built is None or not os.path.exists(depend) or not os.path.exists(command):
        return False
    if "--coverage-line" not in open(command, errors="replace").read():
        return False
    sources = open(depend).read().partition(":")[2].replace("\\\n", " ").split()
    return all((mtime(name) or float("inf")) <= built for name in sources)


def data_current(test, build, shared, programs, bench):
    """The verdict and coverage data of the last Verilator run of test, or
    None when they are missing or older than its model (that of bench) or its
    program."""
    rundir = os.path.join(build, "runs", run_tests.run_tag(test, "verilator"))
    dat = os.path.join(rundir, "coverage.dat")
    verdict = os.path.join(rundir, "verdict")
    written = mtime(verdict)
    if written is None:
        return None
    top = os.path.basename(bench)
    if written < (mtime(os.path.join(shared, "vl", top, "V" + top)) or float("inf")):
        return None
    if ":" in test and written < programs:
        return None
    status, _, seconds = open(verdict).read().strip().partition("\t")
    if status == "pass" and not os.path.exists(dat):
        return None
    return test, status, dat, float(seconds or 0)


EXCLUSION = re.compile(r'^(?P<file>\S+)\s+(?:function\s+(?P<function>\w+)|'
                       r'text\s+"(?P<text>(?:[^"\\]|\\.)*)")\s+(?P<reason>\S.*)$')


def normal(text):
    return " ".join(text.split())


def load_exclusions(path):
    """Lines left out of the count, as {(file, line): entry}, and the entries.
    An entry is a function, whose lines from its header to its endfunction are
    left out, or the text of exactly one line of the file, spaces aside."""
    excluded = {}
    entries = []
    if not os.path.exists(path):
        raise SystemExit(f"{path}: missing")
    for number, line in enumerate(open(path), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = EXCLUSION.match(line)
        if not match:
            raise SystemExit(f"{path}:{number}: expected 'file function name reason' or "
                             f"'file text \"line\" reason', got '{line}'")
        name = match["file"]
        if not os.path.exists(name):
            raise SystemExit(f"{path}:{number}: no file {name}")
        rows = [normal(text) for text in open(name, errors="replace")]
        if match["function"]:
            header = re.compile(r"^function\b.*\b" + match["function"] + r"\s*[;(]")
            starts = [i for i, text in enumerate(rows) if header.match(text)]
            if len(starts) != 1:
                raise SystemExit(f"{path}:{number}: {len(starts)} functions "
                                 f"{match['function']} in {name}, expected one")
            ends = [i for i in range(starts[0], len(rows)) if rows[i].startswith("endfunction")]
            if not ends:
                raise SystemExit(f"{path}:{number}: no endfunction after "
                                 f"{match['function']} in {name}")
            span = range(starts[0] + 1, ends[0] + 2)
            what = f"{name} function {match['function']}"
        else:
            text = normal(match["text"].replace('\\"', '"'))
            span = [i + 1 for i, row in enumerate(rows) if row == text]
            if len(span) != 1:
                raise SystemExit(f"{path}:{number}: text found on {len(span)} lines of "
                                 f"{name}, expected one: {text}")
            what = f"{name} line {span[0]}: {text}"
        entry = (number, what, match["reason"])
        entries.append(entry)
        for row in span:
            excluded[(name, row)] = entry
    return excluded, entries


def dat_records(path):
    """Yields (fields, count) for each point of a Verilator coverage file."""
    for line in open(path, encoding="utf-8", errors="replace"):
        if not line.startswith("C '"):
            continue
        body, _, count = line.rstrip("\n").rpartition("' ")
        fields = {}
        for item in body[3:].split("\x01"):
            if "\x02" in item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        if not count.strip().isdigit():
            raise SystemExit(f"{path}: unparsed count in '{line.strip()}'")
        yield fields, int(count)


def plan_point(fields):
    """Name of a cover point of the plan, or None for any other point."""
    if fields.get("t") not in ("user", "covergroup"):
        return None
    source = os.path.relpath(fields.get("f", "")) if fields.get("f", "").startswith("/") \
        else fields.get("f", "")
    if not source.startswith(PLAN_FILES):
        return None
    if fields.get("t") == "covergroup":
        # hierarchy is covergroup.coverpoint.bin
        return fields.get("h", "")
    # Verilator appends the parameters to the module name of the page
    module = re.sub(r"__S\w*$", "", fields.get("page", "").partition("/")[2])
    return module + "." + fields.get("o", "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--known", default="")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--benches", default="", help="<test>=<testbench> words")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    started = time.time()
    build = os.path.normpath(args.build)
    shared = os.path.join(build, "shared")
    os.makedirs(os.path.join(build, "logs"), exist_ok=True)
    known = set(args.known.split())
    excluded, entries = load_exclusions(args.exclusions)
    failed = []

    # ------------------------------------------------------------------------
    # data of make test, builds and runs where it is missing or stale
    # ------------------------------------------------------------------------
    programs = max(mtime(name) for pattern in PROGRAM_SOURCES for name in glob.glob(pattern))
    bench = run_tests.read_benches(args.benches)
    bench = {test: run_tests.bench_of(test, bench) for test in args.tests}
    benches = sorted(set(bench.values()))
    stale = [tb for tb in benches if not model_current(tb, shared)]
    runs = [data_current(test, build, shared, programs, bench[test]) for test in args.tests]
    # a model built again here makes the data of all its tests stale
    again = [test for test, run in zip(args.tests, runs)
             if run is None or bench[test] in stale]
    built = {tb: "pass" for tb in benches}
    expected = run_tests.Times(build)

    def build_bench(tb):
        _, status, log = run_tests.build_one(tb, build, shared, TIMEOUT, cores)
        built[tb] = status
        built[tb + ".log"] = log
        return status

    # one pool of the stale builds and the runs that they hold up
    tasks = {}
    cores = min(run_tests.BUILD_CORES, max(1, args.jobs))
    for tb in stale:
        tasks[("build", tb)] = {"work": lambda t=tb: build_bench(t), "after": (), "cores": cores,
                                "weight": expected("build", tb)}
    for test in again:
        tb = bench[test]
        tasks[("verilator", test)] = {
            "work": lambda t=test, b=tb: run_tests.run_one(t, "verilator", build, shared, TIMEOUT,
                                                           built, b),
            "after": (("build", tb),) if tb in stale else (),
            "weight": expected("verilator", test)}
    run_tests.run_pool(tasks, args.jobs)
    failed_builds = [tb for tb in stale if built[tb] != "pass"]
    if failed_builds:
        print("coverage build failed: " + " ".join(failed_builds))
        return 1

    runs = [data_current(test, build, shared, programs, bench[test]) or
            (test, "FAIL", "", 0.0) for test in args.tests]
    for test, status, dat, seconds in runs:
        state = "pass" if status == "pass" else ("known failure" if test in known else "FAIL")
        print(f"{state:<14} {seconds:7.1f} s  {test}")
        if status != "pass" and test not in known:
            failed.append(test)
    missing = [test for test, _status, dat, _s in runs
               if not os.path.exists(dat) and test not in known]
    if missing:
        print("no coverage data from: " + " ".join(missing))
    data = [dat for _test, _status, dat, _s in runs if os.path.exists(dat)]
    if not data:
        return 1

    # ------------------------------------------------------------------------
    # lines and branches of rtl/
    # ------------------------------------------------------------------------
    info = os.path.join(build, "merged.info")
    subprocess.run(["verilator_coverage", "--write-info", info, *data], check=True)

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    used = set()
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
                used.add(excluded[(current, key)])
                continue
            lines[current][key] = max(lines[current].get(key, 0), int(count))
        elif record.startswith("BRDA:"):
            number, block, branch, count = record[5:].split(",")
            if (current, int(number)) in excluded:
                used.add(excluded[(current, int(number))])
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
    print()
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
    print(f"{len(entries)} exclusion(s) of {args.exclusions}, each with its reason")
    unused = [entry for entry in entries if entry not in used]
    for number, what, _reason in unused:
        print(f"exclusion matches no counted line: {args.exclusions}:{number} {what}")

    # ------------------------------------------------------------------------
    # cover points of the plan, with the tests that hit each
    # ------------------------------------------------------------------------
    hits = collections.defaultdict(list)
    for test, _status, dat, _s in runs:
        if not os.path.exists(dat):
            continue
        seen = collections.Counter()
        for fields, count in dat_records(dat):
            point = plan_point(fields)
            if point:
                seen[point] += count
        for point, count in seen.items():
            hits[point]
            if count:
                hits[point].append(test)
    print()
    print(f"{'cover point':<52} {'tests':>5}  hit by")
    unhit = []
    for point in sorted(hits):
        tests = hits[point]
        shown = " ".join(t.replace("top/tb_top:", "") for t in tests[:4])
        if len(tests) > 4:
            shown += f" and {len(tests) - 4} more"
        print(f"{point:<52} {len(tests):>5}  {shown if tests else 'NOT HIT'}")
        if not tests:
            unhit.append(point)
    print(f"{len(hits) - len(unhit)} of {len(hits)} cover points hit")

    # ------------------------------------------------------------------------
    # verdict
    # ------------------------------------------------------------------------
    ok = line_pct >= GOAL and branch_pct >= GOAL
    print()
    print(f"goal {GOAL:.0f}% of lines and branches: {'met' if ok else 'NOT MET'}")
    if failed:
        print("tests failed in the coverage build: " + " ".join(failed))
    if unhit:
        print("cover points not hit: " + " ".join(unhit))
    if unused:
        print(f"{len(unused)} exclusion(s) match no counted line")
    print(f"{len(args.tests)} tests: {len(stale)} model(s) built and {len(again)} test(s) run "
          f"here, {args.jobs} jobs, {(time.time() - started) / 60:.1f} min")
    return 0 if ok and not failed and not missing and not unhit and not unused and hits else 1


if __name__ == "__main__":
    sys.exit(main())
