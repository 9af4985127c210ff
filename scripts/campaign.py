#!/usr/bin/env python3
# =============================================================================
# campaign.py : error injection campaign over fixed seeds
# =============================================================================
"""Runs the injection programs (directed, random seeds at marks, and random
seeds at marks and random cycles) in tb_top in Verilator and in the
four-state simulator, then sums the injection report lines of every run per
array and class, and per trigger. Exits non-zero when a run fails, its
summary line is missing, an array and class is never injected or an
injection is not recovered."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

DIRECTED = ["inject_dmem", "inject_lock", "inject_straddle", "inject_wrong_path", "inject_l1_syllable",
            "inject_tags", "fetch_error", "prefetch_error"]
SIMS = {"verilator": "sim-run", "four-state": "sim4"}
REPORT = re.compile(r"^inject: (\S+)\s+(\S+)\s+injected (\d+), events checked (\d+), recovered (\d+)$")
SUMMARY = re.compile(r"^inject: (\d+) marks, (\d+) injections, (\d+) skipped, (\d+) repeated events, "
                     r"DMEM banks ((?:\d+ ?){8})$")
POISONED = re.compile(r"^inject: poisoned lines of random injections: (\d+) machine checks, (\d+) read first by "
                      r"a flushed fetch$")
TRIGGER = re.compile(r"^inject: trigger (\S+)\s+injected (\d+), skipped (\d+)$")
KIND = re.compile(r"^inject: cycle \d+ kind (\d+) at [0-9a-f]{8}$")
# kinds of the random draw, each of which must be drawn somewhere in the campaign
RANDOM_KINDS = list(range(1, 12)) + [14, 15, 16]
# arrays and classes that every simulator must inject, the scrubber's only
# with injections at random cycles
ARRAY_CLASSES = [("l1_data", "single"), ("l1_data", "double"), ("l1_parity", "single"), ("l1_tag", "single"),
                 ("l1_tag", "double"), ("l2_data", "single"), ("l2_data", "double"), ("l2_tag", "single"),
                 ("l2_tag", "double"), ("l2_state", "single"), ("l2_state", "double"), ("dmem", "single"),
                 ("dmem", "double")]
SCRUB_CLASSES = [("dmem_scrub", "single"), ("dmem_scrub", "double")]


def make(args, log):
    with open(log, "w") as handle:
        result = subprocess.run(["make", "--no-print-directory", *args], stdout=handle,
                                stderr=subprocess.STDOUT, check=False)
    return result.returncode == 0


def run_one(case, sim, build):
    folder = os.path.join(build, "campaign", "%s_%s" % (case, sim.replace("-", "_")))
    os.makedirs(folder, exist_ok=True)
    args = ["sim-top", "CASE=" + case, "TOP_SIM=" + SIMS[sim], "BUILD=" + build]
    args += ["RUNDIR=" + folder] if sim == "verilator" else ["SIM4_DIR=" + folder]
    passed = make(args, os.path.join(folder, "make.log"))
    log = os.path.join(folder, "run.log")
    lines = open(log).read().splitlines() if os.path.exists(log) else []
    passed = passed and "TEST PASSED" in lines
    return case, sim, passed, lines, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--cycle-seeds", default="")
    parser.add_argument("--output", default="")
    args = parser.parse_args()

    build = os.path.relpath(args.build)
    cases = DIRECTED + ["inj_%s" % seed for seed in args.seeds.split()]
    cases += ["injc_%s" % seed for seed in args.cycle_seeds.split()]
    os.makedirs(os.path.join(build, "campaign"), exist_ok=True)
    if not make(["sim-build", "TB=top/tb_top", "BUILD=" + build], os.path.join(build, "campaign", "build.log")):
        print("campaign: the Verilator build of tb_top failed")
        return 1
    # programs first, so that parallel runs do not assemble the same file
    progs = [os.path.join(build, "progs", case + ".hex") for case in cases]
    if not make(["BUILD=" + build, *progs], os.path.join(build, "campaign", "progs.log")):
        print("campaign: a program did not assemble")
        return 1

    totals = {}
    triggers = {}
    poisoned = {sim: [0, 0] for sim in SIMS}
    banks = {sim: [0] * 8 for sim in SIMS}
    kinds = {sim: {} for sim in SIMS}
    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = [pool.submit(run_one, case, sim, build) for sim in SIMS for case in cases]
        for job in jobs:
            case, sim, passed, lines, log = job.result()
            reports = [REPORT.match(line) for line in lines]
            summary = [SUMMARY.match(line) for line in lines]
            reports = [match for match in reports if match]
            summary = [match for match in summary if match]
            for match in filter(None, (TRIGGER.match(line) for line in lines)):
                counts = triggers.setdefault((sim, match.group(1)), [0, 0])
                counts[0] += int(match.group(2))
                counts[1] += int(match.group(3))
            if case.startswith(("inj_", "injc_")):
                for match in filter(None, (KIND.match(line) for line in lines)):
                    kind = int(match.group(1))
                    kinds[sim][kind] = kinds[sim].get(kind, 0) + 1
            for match in filter(None, (POISONED.match(line) for line in lines)):
                poisoned[sim][0] += int(match.group(1))
                poisoned[sim][1] += int(match.group(2))
            if not passed or not summary:
                failures.append("%s (%s): %s" % (case, sim, os.path.relpath(log)))
            for match in reports:
                key = (sim, match.group(1), match.group(2))
                counts = totals.setdefault(key, [0, 0, 0])
                for index in range(3):
                    counts[index] += int(match.group(3 + index))
            for match in summary:
                for bank, hits in enumerate(match.group(5).split()):
                    banks[sim][bank] += int(hits)

    lines = ["%-12s %-10s %-7s %9s %9s %9s" % ("simulator", "array", "class", "injected", "checked",
                                                 "recovered")]
    for key in sorted(totals):
        lines.append("%-12s %-10s %-7s %9d %9d %9d" % (key + tuple(totals[key])))
    for key in sorted(triggers):
        lines.append("%-12s trigger %-7s injected %5d, skipped %5d" % (key + tuple(triggers[key])))
    for sim in SIMS:
        lines.append("%-12s poisoned lines of random injections: %d machine checks, %d read first by a flushed "
                     "fetch" % (sim, poisoned[sim][0], poisoned[sim][1]))
    for sim in SIMS:
        lines.append("%-12s DMEM injections per bank: %s" % (sim, " ".join(str(hits) for hits in banks[sim])))
    failed_runs = len(failures)
    for sim in SIMS:
        lines.append("%-12s random injections per kind: %s" % (
            sim, " ".join("%d:%d" % (kind, kinds[sim].get(kind, 0)) for kind in RANDOM_KINDS)))
        missing = [kind for kind in RANDOM_KINDS if kinds[sim].get(kind, 0) == 0]
        if missing and (args.seeds.split() or args.cycle_seeds.split()):
            failures.append("%s: kinds %s never drawn" % (sim, " ".join(str(kind) for kind in missing)))
    required = ARRAY_CLASSES + (SCRUB_CLASSES if args.cycle_seeds.split() else [])
    for sim in SIMS:
        missing = ["%s %s" % pair for pair in required if totals.get((sim,) + pair, [0])[0] == 0]
        if missing:
            failures.append("%s: never injected: %s" % (sim, ", ".join(missing)))
    for key in sorted(totals):
        if totals[key][2] != totals[key][0]:
            failures.append("%s %s %s: %d of %d injections recovered" % (key + (totals[key][2], totals[key][0])))
    lines.append("%d runs, %d failed" % (len(cases) * len(SIMS), failed_runs))
    lines += ["FAIL " + failure for failure in failures]
    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.output:
        with open(args.output, "w") as handle:
            handle.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
