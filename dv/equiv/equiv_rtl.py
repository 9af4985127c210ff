#!/usr/bin/env python3
# =============================================================================
# equiv_rtl.py : equivalence of one unit top against an earlier revision
# =============================================================================
"""Both revisions are flattened with their arrays taken apart into
registers, and the RAM macros and the modules named with --blackbox stay
black boxes, compared at their pins. A rule file names the registers that
moved into a new instance, one line each:

    gate-match <name in the new design> <name in the old design>

The sby strategy proves each partition by k-induction with smtbmc and
yices, which covers the next state of the matched registers. The sat
strategy is faster but was seen to pass a register whose next state had
been changed. Every partition must be proved, so one that is not
equivalent, undecided or out of time fails the run.
"""

import argparse
import os
import shutil
import subprocess
import sys
import tarfile
import io
import glob
import fnmatch


def expand(flist, root):
    incdirs, files = [], []
    for line in open(os.path.join(root, flist)):
        line = line.split("#")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            incdirs.append(os.path.join(root, line[len("+incdir+"):]))
        elif line.startswith("-f "):
            more_inc, more_files = expand(line[3:].strip(), root)
            incdirs += more_inc
            files += more_files
        else:
            files.append(os.path.join(root, line))
    return incdirs, files


def read_script(root, flist, top, blackboxes):
    incdirs, files = expand(flist, root)
    incdirs = list(dict.fromkeys(incdirs))
    files = list(dict.fromkeys(files))
    inc = " ".join("-I" + d for d in incdirs)
    lines = []
    for path in files:
        name = os.path.splitext(os.path.basename(path))[0]
        if "/macros/" in path or name in blackboxes:
            lines.append(f"read_verilog -sv -lib {inc} {path}")
        else:
            lines.append(f"read_verilog -sv -mem2reg {inc} {path}")
    lines.append(f"prep -flatten -top {top}")
    lines.append("memory_map")
    lines.append("opt_clean")
    return lines


def export(rev, root):
    os.makedirs(root)
    archive = subprocess.run(["git", "archive", rev, "rtl"], check=True,
                             capture_output=True).stdout
    tarfile.open(fileobj=io.BytesIO(archive)).extractall(root)


def strategy_section(args):
    lines = [f"[strategy {args.strategy}]", f"use {args.strategy}", f"depth {args.depth}"]
    if args.strategy == "sby":
        lines.append("engine smtbmc yices")
    if args.timeout:
        lines.append(f"timeout {args.timeout}")
    return lines + [""]


def run_selected(args, run, eqy_file):
    # A selection never passes, because the partitions left out are not proved.
    setup = subprocess.run(["eqy", "-f", "-m", "-d", run, eqy_file])
    if setup.returncode != 0:
        return setup
    names = [os.path.splitext(os.path.basename(path))[0]
             for path in glob.glob(os.path.join(run, "partitions", "*.il"))]
    targets = [f"strategies/{name}/{args.strategy}/status" for name in sorted(names)
               if any(fnmatch.fnmatch(name, pattern) for pattern in args.partition)]
    if not targets:
        print(f"{args.top}: no partition matches {' '.join(args.partition)}")
        return setup
    result = subprocess.run(["make", "-k", "-j", str(args.jobs), "-C", run,
                             "-f", "strategies.mk"] + targets)
    for verdict in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT"):
        if os.path.exists(os.path.join(run, verdict)):
            os.remove(os.path.join(run, verdict))
    return result


def partition_status(run, strategy):
    # A partition without a status file never finished, so it counts as an error.
    partitions = {}
    for path in glob.glob(os.path.join(run, "partitions", "*.il")):
        name = os.path.splitext(os.path.basename(path))[0]
        status_file = os.path.join(run, "strategies", name, strategy, "status")
        verdict = "ERROR"
        if os.path.exists(status_file):
            words = open(status_file).read().split()
            verdict = words[0] if words else "ERROR"
        partitions[name] = verdict
    return partitions


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--flist", required=True)
    parser.add_argument("--gold-flist", help="file list of the old revision, if it differs")
    parser.add_argument("--rev", default="main")
    parser.add_argument("--rules", help="file of gate-match rules")
    parser.add_argument("--blackbox", nargs="*", default=[])
    parser.add_argument("--strategy", choices=("sby", "sat"), default="sby")
    parser.add_argument("--depth", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=3600,
                        help="seconds allowed for one partition, 0 for none")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--partition", nargs="*", default=[],
                        help="prove only the partitions that match these patterns")
    parser.add_argument("--build", default="build/equiv")
    parser.add_argument("--gate-root", default=".", help="tree that holds the new RTL")
    parser.add_argument("--gate-rev", help="revision that holds the new RTL, in place of --gate-root")
    args = parser.parse_args()

    work = os.path.abspath(os.path.join(args.build, args.top))
    gold_root = os.path.join(work, "gold_src")
    shutil.rmtree(work, ignore_errors=True)
    export(args.rev, gold_root)
    gate_root = os.path.abspath(args.gate_root)
    if args.gate_rev:
        gate_root = os.path.join(work, "gate_src")
        export(args.gate_rev, gate_root)

    gold = read_script(gold_root, args.gold_flist or args.flist, args.top, args.blackbox)
    gate = read_script(gate_root, args.flist, args.top, args.blackbox)

    config = ["[options]", "insbuf off", "", "[gold]"] + gold + ["", "[gate]"] + gate + [""]
    if args.rules:
        config.append("[match *]")
        for line in open(args.rules):
            line = line.split("#")[0].strip()
            if line:
                config.append(line)
        config.append("")
    config += strategy_section(args)
    eqy_file = os.path.join(work, f"{args.top}.eqy")
    with open(eqy_file, "w") as handle:
        handle.write("\n".join(config))

    run = os.path.join(work, "run")
    if args.partition:
        result = run_selected(args, run, eqy_file)
    else:
        result = subprocess.run(["eqy", "-f", "-k", "-j", str(args.jobs), "-d", run, eqy_file])

    # eqy leaves a file named after its verdict in the work folder
    verdicts = [name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                if os.path.exists(os.path.join(run, name))]
    status = verdicts[0] if len(verdicts) == 1 else "ERROR"

    # partition verdicts
    partitions = partition_status(run, args.strategy)
    if args.partition:
        selected = {name: verdict for name, verdict in partitions.items()
                    if any(fnmatch.fnmatch(name, pattern) for pattern in args.partition)}
        print(f"{args.top}: {len(partitions) - len(selected)} of {len(partitions)} "
              f"partitions not run")
        partitions = selected
    unproved = {name: verdict for name, verdict in partitions.items() if verdict != "PASS"}
    if args.partition:
        status = "FAIL" if unproved else "PARTIAL"
        if result.returncode != 0 or not partitions:
            status = "ERROR"
    for name, verdict in sorted(unproved.items()):
        print(f"{args.top}: partition {name}: {verdict}")
    if not partitions or unproved:
        status = "FAIL" if status == "PASS" else status
    print(f"{args.top}: {status}, strategy {args.strategy}, "
          f"{len(partitions) - len(unproved)} of {len(partitions)} partitions proved")
    sys.exit(0 if (result.returncode == 0 and status == "PASS") else 1)


if __name__ == "__main__":
    main()
