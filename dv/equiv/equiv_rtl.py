#!/usr/bin/env python3
# =============================================================================
# equiv_rtl.py : equivalence of one unit top against an earlier revision
# =============================================================================
"""Both revisions are flattened with their arrays taken apart into
registers, and the RAM macros and the modules named with --blackbox stay
black boxes, compared at their pins. A rule file names the registers that
moved into a new instance, one line each:

    gate-match <name in the new design> <name in the old design>
"""

import argparse
import os
import shutil
import subprocess
import sys
import tarfile
import io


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--flist", required=True)
    parser.add_argument("--gold-flist", help="file list of the old revision, if it differs")
    parser.add_argument("--rev", default="main")
    parser.add_argument("--rules", help="file of gate-match rules")
    parser.add_argument("--blackbox", nargs="*", default=[])
    parser.add_argument("--depth", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build", default="build/equiv")
    parser.add_argument("--gate-root", default=".", help="tree that holds the new RTL")
    args = parser.parse_args()

    work = os.path.abspath(os.path.join(args.build, args.top))
    gold_root = os.path.join(work, "gold_src")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(gold_root)
    archive = subprocess.run(["git", "archive", args.rev, "rtl"], check=True,
                             capture_output=True).stdout
    tarfile.open(fileobj=io.BytesIO(archive)).extractall(gold_root)

    gold = read_script(gold_root, args.gold_flist or args.flist, args.top, args.blackbox)
    gate = read_script(os.path.abspath(args.gate_root), args.flist, args.top, args.blackbox)

    config = ["[options]", "insbuf off", "", "[gold]"] + gold + ["", "[gate]"] + gate + [""]
    if args.rules:
        config.append("[match *]")
        for line in open(args.rules):
            line = line.split("#")[0].strip()
            if line:
                config.append(line)
        config.append("")
    config += ["[strategy sat]", "use sat", f"depth {args.depth}", ""]
    eqy_file = os.path.join(work, f"{args.top}.eqy")
    with open(eqy_file, "w") as handle:
        handle.write("\n".join(config))

    result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d",
                             os.path.join(work, "run"), eqy_file])
    # eqy leaves a file named after its verdict in the work folder
    verdicts = [name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                if os.path.exists(os.path.join(work, "run", name))]
    status = verdicts[0] if len(verdicts) == 1 else "ERROR"
    print(f"{args.top}: {status}")
    sys.exit(0 if (result.returncode == 0 and status == "PASS") else 1)


if __name__ == "__main__":
    main()
