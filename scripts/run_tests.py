#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs every testbench in both simulators
# =============================================================================
"""Run each listed testbench with Verilator, four-state, and four-state from a
random start; print one line per run and a closing count."""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

RUNS = (
    ("verilator", ["sim"]),
    ("four-state", ["sim4"]),
    ("four-state random start", ["sim4", "RANDINIT=1"]),
)


def run_one(test, label, make_args, build, timeout):
    log_dir = os.path.join(build, "runs")
    os.makedirs(log_dir, exist_ok=True)
    tag = test.replace("/", "_") + "_" + label.replace(" ", "_")
    log = os.path.join(log_dir, tag + ".log")
    cmd = ["make", "--no-print-directory", *make_args, "TB=" + test,
           "BUILD=" + os.path.join(build, tag)]
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False)
        status = "pass" if result.returncode == 0 else "FAIL"
    except subprocess.TimeoutExpired:
        status = "FAIL (time-out)"
    return test, label, status, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--known", default="")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    if not args.tests:
        print("no test is listed")
        print("0 passed, 1 failed")
        return 1

    known = set(args.known.split())
    jobs = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for test in args.tests:
            for label, make_args in RUNS:
                jobs.append(pool.submit(run_one, test, label, make_args,
                                        args.build, args.timeout))
        results = [job.result() for job in jobs]

    passed = failed = known_failed = 0
    for test, label, status, seconds, log in sorted(results):
        note = ""
        if status != "pass":
            if test in known:
                known_failed += 1
                note = "  (known issue)"
            else:
                failed += 1
                note = "  log: " + log
        else:
            passed += 1
        print(f"{status:<16} {test:<34} {label:<24} {seconds:7.1f} s{note}")

    if known_failed:
        print(f"{known_failed} run(s) of known-issue tests failed; they are listed "
              "in dv/known_failures.txt and do not fail the suite")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
