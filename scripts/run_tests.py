#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs every testbench in both simulators
# =============================================================================
"""Build each testbench once for Verilator with coverage, then run every test
in Verilator, in the four-state simulator and in the four-state simulator from
a random start. A test word is <unit>/tb_<name>, or <unit>/tb_<name>:<case>
for a top-level program. Each Verilator run leaves its coverage data and its
verdict in its run folder, where coverage.py takes them up. Prints one line a
run and a closing count."""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

RUNS = ("verilator", "four-state", "four-state random start")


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


def run_tag(test, label):
    tb, _, case = test.partition(":")
    return (tb + ("_" + case if case else "")).replace("/", "_") + "_" + label.replace(" ", "_")


def run_one(test, label, build, shared, timeout, built):
    tb, _, case = test.partition(":")
    tag = run_tag(test, label)
    log = os.path.join(build, "logs", tag + ".log")
    rundir = os.path.join(build, "runs", tag)
    if label == "verilator":
        if built.get(tb) != "pass":
            return test, label, "FAIL (build)", 0.0, built.get(tb + ".log", "")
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


def build_one(tb, build, shared, timeout):
    log = os.path.join(build, "logs", tb.replace("/", "_") + "_build.log")
    status, _ = make(["sim-build", "TB=" + tb, "BUILD=" + shared, "COV=1"], log, timeout)
    return tb, status, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--known", default="")
    parser.add_argument("--selftest", default="")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    if not args.tests:
        print("no test is listed")
        print("0 passed, 1 failed")
        return 1

    build = os.path.normpath(args.build)
    shared = os.path.join(build, "shared")
    os.makedirs(os.path.join(build, "logs"), exist_ok=True)
    known = set(args.known.split())
    results = []

    # model and assembler self-tests
    for target in args.selftest.split():
        log = os.path.join(build, "logs", target + ".log")
        status, seconds = make([target, "BUILD=" + os.path.join(build, "self")], log,
                               args.timeout)
        results.append((target, "self-test", status, seconds, log))

    # one Verilator build per testbench
    benches = sorted({t.partition(":")[0] for t in args.tests})
    built = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for tb, status, log in pool.map(lambda t: build_one(t, build, shared, args.timeout),
                                        benches):
            built[tb] = status
            built[tb + ".log"] = log

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = [pool.submit(run_one, test, label, build, shared, args.timeout, built)
                for test in args.tests for label in RUNS]
        results += [job.result() for job in jobs]

    passed = failed = known_failed = 0
    for test, label, status, seconds, log in results:
        note = ""
        if status == "pass":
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
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
