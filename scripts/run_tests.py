#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs every testbench in both simulators
# =============================================================================
"""Build each testbench once for Verilator with coverage, then run every test
in Verilator, in the four-state simulator and in the four-state simulator from
a random start. A test word is <unit>/tb_<name>, or <unit>/tb_<name>:<case>
for a top-level program. Tests named in --benches run on the build of the
testbench given there, which serves several tests. Each Verilator run leaves its coverage data and its
verdict in its run folder, where coverage.py takes them up. Prints one line a
build and a run and a closing count."""

import argparse
import concurrent.futures
import fnmatch
import os
import subprocess
import sys
import time

RUNS = ("verilator", "four-state", "four-state random start")
# cores of one Verilator build
BUILD_CORES = 2
# expected seconds of each build and run, measured ones take precedence
TIME_TABLE = "dv/test_times.txt"
TIME_FILE = "times.txt"
KINDS = {"verilator": "verilator", "four-state": "four-state",
         "four-state random start": "random", "build": "build", "self-test": "self"}


def make(args, log, timeout):
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(["make", "--no-print-directory", *args],
                                    stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False)
        status = "pass" if result.returncode == 0 else "FAIL"
    except subprocess.TimeoutExpired:
        status = "FAIL (time-out)"
    return status, time.time() - start


def read_benches(words):
    """{test: testbench} of the <test>=<testbench> words of BENCHES."""
    benches = {}
    for word in words.split():
        test, _, bench = word.partition("=")
        if not test or not bench:
            raise SystemExit(f"expected <test>=<testbench> in the test benches, got '{word}'")
        benches[test] = bench
    return benches


def bench_of(test, benches):
    """Testbench whose Verilator build runs test."""
    tb = test.partition(":")[0]
    return benches.get(tb, tb)


def run_tag(test, label):
    tb, _, case = test.partition(":")
    return (tb + ("_" + case if case else "")).replace("/", "_") + "_" + label.replace(" ", "_")


def run_one(test, label, build, shared, timeout, built, bench=None):
    tb, _, case = test.partition(":")
    bench = bench or tb
    tag = run_tag(test, label)
    log = os.path.join(build, "logs", tag + ".log")
    rundir = os.path.join(build, "runs", tag)
    if label == "verilator":
        if built.get(bench) != "pass":
            return test, label, "FAIL (build)", 0.0, built.get(bench + ".log", "")
        base = ["TB=" + tb, "BUILD=" + shared, "RUNDIR=" + rundir]
        sim = "sim-run"
    else:
        base = ["TB=" + tb, "BUILD=" + rundir, "SIM4_DIR=" + rundir]
        sim = "sim4"
        if label.endswith("random start"):
            base.append("RANDINIT=1")
    if case:
        args = ["sim-top", "CASE=" + case, "TOP_SIM=" + sim, *base]
        if label == "verilator":
            # programs are assembled into the shared build folder
            args.append("TOP_PROG_DIR=" + os.path.join(rundir, "progs"))
    else:
        args = [sim, *base]
    verdict = os.path.join(rundir, "verdict")
    for name in (verdict, os.path.join(rundir, "coverage.dat")):
        if os.path.exists(name):
            os.remove(name)
    status, seconds = make(args, log, timeout)
    if label == "verilator":
        os.makedirs(rundir, exist_ok=True)
        with open(verdict, "w") as handle:
            handle.write(f"{status}\t{seconds:.1f}\n")
    return test, label, status, seconds, log


def build_one(tb, build, shared, timeout, cores=0):
    log = os.path.join(build, "logs", tb.replace("/", "_") + "_build.log")
    status, _ = make(["sim-build", "TB=" + tb, "BUILD=" + shared, "COV=1", f"VL_JOBS={cores}"],
                     log, timeout)
    return tb, status, log


# -----------------------------------------------------------------------------
# expected times
# -----------------------------------------------------------------------------
def read_times(path):
    """{(kind, name): seconds} of a table whose lines are 'seconds kind name';
    a name may be a pattern such as system/* or *."""
    times = {}
    if not os.path.exists(path):
        return times
    for number, line in enumerate(open(path), 1):
        line = line.partition("#")[0].split()
        if not line:
            continue
        if len(line) != 3 or line[1] not in KINDS.values():
            raise SystemExit(f"{path}:{number}: expected 'seconds kind name', got '{' '.join(line)}'")
        times[(line[1], line[2])] = float(line[0])
    return times


class Times:
    """Seconds expected for a build or a run: as measured by the last run in
    the build folder, else from the committed table, else from its closest
    pattern there."""

    def __init__(self, build):
        self.measured = read_times(os.path.join(build, TIME_FILE))
        self.table = read_times(TIME_TABLE)
        self.patterns = sorted(((kind, name) for kind, name in self.table if "*" in name),
                               key=lambda key: -len(key[1]))

    def __call__(self, kind, name):
        for times in (self.measured, self.table):
            if (kind, name) in times:
                return times[(kind, name)]
        for key in self.patterns:
            if key[0] == kind and fnmatch.fnmatchcase(name, key[1]):
                return self.table[key]
        return 60.0

    def write(self, build, results):
        merged = dict(self.measured)
        for kind, name, seconds in results:
            merged[(kind, name)] = seconds
        with open(os.path.join(build, TIME_FILE), "w") as handle:
            for (kind, name), seconds in sorted(merged.items(), key=lambda item: item[0]):
                handle.write(f"{seconds:8.1f} {kind:<10} {name}\n")


# -----------------------------------------------------------------------------
# one pool of builds and runs
# -----------------------------------------------------------------------------
def run_pool(tasks, jobs):
    """Runs tasks, each a dict with work, weight (expected seconds), cores
    and after (the keys that it waits for), on jobs cores. A task whose
    inputs are done starts in order of the longest chain of expected seconds
    that it begins, when its cores are free. Returns {key: result of work}."""
    chain = {}

    def length(key):
        if key not in chain:
            chain[key] = tasks[key]["weight"] + max(
                (length(other) for other in tasks if key in tasks[other]["after"]), default=0.0)
        return chain[key]

    def cores(key):
        return min(tasks[key].get("cores", 1), jobs)

    for key in tasks:
        length(key)
    done = {}
    waiting = set(tasks)
    running = {}
    jobs = max(1, jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while waiting or running:
            ready = sorted((key for key in waiting if all(k in done for k in tasks[key]["after"])),
                           key=lambda key: (-chain[key], key))
            free = jobs - sum(cores(key) for key in running.values())
            for key in ready:
                # the head of the longest chain is never passed over
                if cores(key) > free:
                    break
                free -= cores(key)
                waiting.discard(key)
                running[pool.submit(tasks[key]["work"])] = key
            finished, _ = concurrent.futures.wait(running,
                                                  return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                done[running.pop(future)] = future.result()
    return done


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--known", default="")
    parser.add_argument("--selftest", default="")
    parser.add_argument("--benches", default="", help="<test>=<testbench> words")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    if not args.tests:
        print("no test is listed")
        print("0 passed, 1 failed")
        return 1

    started = time.time()
    build = os.path.normpath(args.build)
    shared = os.path.join(build, "shared")
    os.makedirs(os.path.join(build, "logs"), exist_ok=True)
    known = set(args.known.split())
    benches = read_benches(args.benches)
    expected = Times(build)
    built = {}
    tasks = {}

    # model and assembler self-tests
    def self_test(target):
        log = os.path.join(build, "logs", target + ".log")
        status, seconds = make([target, "BUILD=" + os.path.join(build, "self")], log,
                               args.timeout)
        return target, "self-test", status, seconds, log

    for target in args.selftest.split():
        tasks[("self", target)] = {"work": lambda t=target: self_test(t), "after": (),
                                   "weight": expected("self", target)}

    # one Verilator build per testbench, before the Verilator runs of its
    # tests
    def build_bench(tb):
        start = time.time()
        _, status, log = build_one(tb, build, shared, args.build_timeout, cores)
        built[tb] = status
        built[tb + ".log"] = log
        return tb, "build", status, time.time() - start, log

    cores = min(BUILD_CORES, max(1, args.jobs))
    for tb in sorted({bench_of(t, benches) for t in args.tests}):
        tasks[("build", tb)] = {"work": lambda t=tb: build_bench(t), "after": (), "cores": cores,
                                "weight": expected("build", tb)}

    for test in args.tests:
        for label in RUNS:
            bench = bench_of(test, benches)
            after = (("build", bench),) if label == "verilator" else ()
            tasks[(label, test)] = {
                "work": lambda t=test, l=label, b=bench: run_one(t, l, build, shared, args.timeout,
                                                                 built, b),
                "after": after, "weight": expected(KINDS[label], test)}

    done = run_pool(tasks, args.jobs)
    expected.write(build, [(KINDS[label], name, seconds)
                           for name, label, status, seconds, _ in done.values()
                           if status in ("pass", "FAIL")])

    # report in the order of the test list, builds first
    order = [key for key in tasks if key[0] in ("self", "build")] + \
            [key for key in tasks if key[0] not in ("self", "build")]
    passed = failed = known_failed = 0
    for key in order:
        test, label, status, seconds, log = done[key]
        note = ""
        if label == "build":
            # a failed build fails the Verilator runs of its tests
            if status != "pass":
                note = "  log: " + os.path.relpath(log)
        elif status == "pass":
            passed += 1
        elif test in known or test.partition(":")[0] in known:
            known_failed += 1
            note = "  (known issue)"
        else:
            failed += 1
            note = "  log: " + os.path.relpath(log)
        print(f"{status:<16} {test:<40} {label:<24} {seconds:7.1f} s{note}")

    if known_failed:
        print(f"{known_failed} run(s) of tests listed in dv/known_failures.txt failed; "
              "they are known issues and do not fail the suite")
    print(f"{passed} passed, {failed} failed, {args.jobs} jobs, "
          f"{(time.time() - started) / 60:.1f} min")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
