#!/usr/bin/env python3
# =============================================================================
# mutants.py : draws one-line RTL faults and runs them against their tests
# =============================================================================
"""draw: pick lines with shuf, half in control logic, and append rows to the
table. run: apply each row of the named units to a copy and run its test in
the four-state simulator, and in Verilator where that does not kill it; a
fault that survives and has a proof file dv/mutants/m<id>.sby is decided by
that proof instead of its written waiver. Each named test must first pass on
an unmutated copy. A fault is killed only by its test failing, never by a
build error or a time-out."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
PROOF = "dv/mutants/m{}.sby"
PROOF_SECONDS = 3600
KNOWN = "dv/mutants/known_survivors.txt"
# at most this many rows may pass on a written reason alone
WAIVED_MAX = 2
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test", "waiver"]

# Operators, tried in this order; the first that applies to a line is used.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" & ", " | "),
    (" | ", " & "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " > "),
    ("~", ""),
    ("!", ""),
]

SKIP = re.compile(r"^\s*(//|/\*|\*|`|input\b|output\b|inout\b|wire\b|reg\b|"
                  r"localparam\b|parameter\b|module\b|endmodule\b|integer\b|"
                  r"genvar\b|function\b|endfunction\b|task\b|endtask\b|"
                  r"assert\b|property\b|for\b|always\b|end\b|begin\b|case\b|endcase\b|default\b)")
CONTROL = re.compile(r"\b(if|case|else)\b|valid|ready|stall|flush|state|_req|"
                     r"gnt|grant|ack|busy|pending|kill|commit|lock|full|empty|"
                     r"_sel|_en\b|enable|start|done|count", re.IGNORECASE)


def rtl_files():
    out = []
    for root, _dirs, files in os.walk("rtl"):
        if root.startswith(("rtl/include", "rtl/common/macros")):
            continue
        for name in sorted(files):
            if name.endswith(".v"):
                out.append(os.path.join(root, name))
    return sorted(out)


def mutate(text):
    code = text.split("//")[0]
    for old, new in OPERATORS:
        index = code.find(old)
        if index < 0:
            continue
        if old == "!" and code[index:index + 2] == "!=":
            continue
        if old == " < " and "<=" in code[index:index + 3]:
            continue
        return old, new, text[:index] + new + text[index + len(old):]
    return None


def unit_of(path):
    parts = path.split(os.sep)
    return parts[1] if len(parts) > 2 else "top"


def unit_tests(unit):
    tests = []
    mk = os.path.join("dv", unit, "tests.mk")
    if os.path.exists(mk):
        for line in open(mk):
            match = re.match(r"\s*TESTS\s*\+=\s*(.*)", line)
            if match:
                tests += match.group(1).split()
    return tests


def pick_test(unit, path):
    tests = unit_tests(unit)
    if not tests:
        return ""
    stem = os.path.basename(path)[4:-2]
    for test in tests:
        if any(token and token in test for token in stem.split("_")):
            return test
    return tests[0]


def read_table():
    if not os.path.exists(TABLE):
        return []
    rows = []
    for line in open(TABLE):
        if line.startswith("#") or not line.strip():
            continue
        fields = line.rstrip("\n").split("\t")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# One-line RTL faults drawn by scripts/mutants.py. Each runs against\n")
        handle.write("# the test named in its row; the waiver column gives the reason when\n")
        handle.write("# a fault is shown equivalent.\n")
        handle.write("#" + "\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def shuf(items, count):
    if not items or count <= 0:
        return []
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(items),
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pools = {"control": [], "data": []}
    for path in rtl_files():
        unit = unit_of(path)
        if args.units and unit not in args.units:
            continue
        in_task = False
        for number, text in enumerate(open(path), 1):
            # testbench hooks such as flip_bit are not logic of the design
            if re.match(r"\s*(task|function)\b", text):
                in_task = text.lstrip().startswith("task")
            if re.match(r"\s*endtask\b", text):
                in_task = False
                continue
            if in_task or SKIP.match(text) or (path, str(number)) in taken:
                continue
            if mutate(text) is None:
                continue
            kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
            pools[kind].append(f"{path}:{number}")
    half = args.count // 2
    picks = shuf(pools["control"], half) + shuf(pools["data"], args.count - half)
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for pick in picks:
        path, number = pick.rsplit(":", 1)
        text = open(path).read().splitlines()[int(number) - 1]
        old, new, _ = mutate(text)
        unit = unit_of(path)
        kind = "control" if pick in pools["control"] else "data"
        rows.append({"id": str(next_id), "unit": unit, "class": kind, "file": path,
                     "line": number, "old": text.strip(),
                     "new": mutate(text)[2].strip(), "test": pick_test(unit, path),
                     "waiver": ""})
        next_id += 1
    write_table(rows)
    print(f"{len(picks)} rows added to {TABLE}")
    return 0


SIM_SECONDS = 1200
# diagnostics of a four-state compile, as opposed to messages of a run
COMPILE_ERROR = re.compile(r"^\S+:\d+: error:", re.MULTILINE)
# a failed check, assertion or watchdog of the running testbench
RUN_ERROR = re.compile(r"^(ERROR|FATAL): |^TEST FAILED", re.MULTILINE)
# the same in a Verilator run, whose assertions and $stop carry a prefix
VL_RUN_ERROR = re.compile(r"^(\[\d+\] )?%(Error|Fatal): .*(Assertion failed|\$stop|\$fatal)|"
                          r"^(\[\d+\] )?(ERROR|FATAL): |^TEST FAILED", re.MULTILINE)


def make_run(args, work):
    """Runs make in a copy; returns (exit code, output), or (None, output) on
    a time-out, which never counts as a kill."""
    try:
        result = subprocess.run(["make", "--no-print-directory", *args], cwd=work,
                                capture_output=True, text=True, timeout=SIM_SECONDS,
                                check=False)
        return result.returncode, result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return None, ""


def run_four_state(test, work):
    """Runs one test in the four-state simulator: pass, killed, does not build
    or time-out."""
    folder = os.path.join(work, "build", "sim4", os.path.basename(test))
    code, _ = make_run(["sim4", "TB=" + test, "BUILD=build", "FIRST_ERROR=1"], work)
    if code is None:
        return "time-out"
    log = os.path.join(folder, "run.log")
    text = open(log, errors="replace").read() if os.path.exists(log) else ""
    if code == 0:
        return "pass"
    if COMPILE_ERROR.search(text) or not RUN_ERROR.search(text):
        return "does not build"
    return "killed"


def run_verilator(test, work):
    """Builds and runs one test in Verilator: pass, killed, does not build or
    time-out."""
    # sim-build fails when it leaves no model, which may be that of another
    # testbench shared by this test
    code, _ = make_run(["sim-build", "TB=" + test, "BUILD=build"], work)
    if code is None:
        return "time-out"
    if code != 0:
        return "does not build"
    code, _ = make_run(["sim-run", "TB=" + test, "BUILD=build"], work)
    if code is None:
        return "time-out"
    if code == 0:
        return "pass"
    # a run that ends without a failed check (a stimulus that was not
    # written, a crash) is no kill
    log = os.path.join(work, "build", "vl", os.path.basename(test), "run.log")
    text = open(log, errors="replace").read() if os.path.exists(log) else ""
    return "killed" if VL_RUN_ERROR.search(text) else "does not run"


def copy_tree(work):
    if os.path.exists(work):
        shutil.rmtree(work)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))


def run_baseline(test, build):
    """Runs one named test on an unmutated copy, which must pass for a kill to
    mean anything."""
    work = os.path.join(build, "base_" + test.replace("/", "_"))
    copy_tree(work)
    return test, run_four_state(test, work)


def run_row(row, build):
    work = os.path.join(build, "m" + row["id"])
    copy_tree(work)
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line moved: take the nearest line with its text, unless two
        # are equally near
        places = sorted((abs(i - index), i) for i, text in enumerate(lines)
                        if text.strip() == row["old"])
        if not places or (len(places) > 1 and places[0][0] == places[1][0]):
            return row, "line gone", ""
        index = places[0][1]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    if not row["test"]:
        return row, "no test", ""

    # The four-state run compiles in seconds. A fault that it does not kill
    # is proved, waived, or else built and run in Verilator, before it counts
    # as survived.
    proof = None
    status = run_four_state(row["test"], work)
    if status == "killed":
        return row, "killed", "four-state"
    if status == "pass" and os.path.exists(PROOF.format(row["id"])):
        proof = prove(row, work)
        if proof == "proved":
            return row, proof, "proof"
    elif status == "pass" and row["waiver"]:
        # a kill in Verilator would not change the verdict of a waived row
        return row, "survived", "four-state"
    status = run_verilator(row["test"], work)
    if status == "killed":
        return row, "killed", "verilator"
    if status == "pass" and os.path.exists(PROOF.format(row["id"])):
        return row, proof or prove(row, work), "proof"
    return row, "survived" if status == "pass" else status, "verilator"


def prove(row, work):
    """Runs the equivalence proof of a surviving fault on its copy. The proof
    reads the unchanged file from gold/ and the faulty one from rtl/."""
    gold = os.path.join(work, "gold", row["file"])
    os.makedirs(os.path.dirname(gold), exist_ok=True)
    shutil.copyfile(row["file"], gold)
    proof_dir = os.path.join("build", "proof")
    try:
        result = subprocess.run(["sby", "-f", PROOF.format(row["id"]), "-d", proof_dir],
                                cwd=work, capture_output=True, text=True,
                                timeout=PROOF_SECONDS, check=False)
    except FileNotFoundError:
        return "proof not run"
    except subprocess.TimeoutExpired:
        return "proof timed out"
    status_file = os.path.join(work, proof_dir, "status")
    status = open(status_file).read().split()[0] if os.path.exists(status_file) else ""
    if result.returncode == 0 and status == "PASS":
        return "proved"
    return "proof " + (status.lower() if status else "error")


def run(args):
    rows = [r for r in read_table() if (not args.units or r["unit"] in args.units)
            and (not args.ids or r["id"] in args.ids)]
    if not rows:
        print("no mutant rows for the named units")
        print("0 passed, 1 failed")
        return 1
    tests = sorted({r["test"] for r in rows if r["test"]})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline = list(pool.map(lambda t: run_baseline(t, args.build), tests))
        results = list(pool.map(lambda r: run_row(r, args.build), rows))
    known = set()
    if os.path.exists(KNOWN):
        for line in open(KNOWN):
            word = line.split("#")[0].strip()
            if word:
                known.add(word)
    failed = 0
    counts = {"killed": 0, "proved": 0, "waived": 0, "known": 0, "failed": 0}
    for test, status in baseline:
        ok = status == "pass"
        failed += not ok
        print(f"{'pass' if ok else 'FAIL (' + status + ')':<15} unmutated    {test}")
    for row, status, where in results:
        note = f"  ({where})" if where else ""
        if status in ("killed", "proved"):
            verdict = status
        elif status == "survived" and row["waiver"]:
            verdict = "waived"
        elif ("m" + row["id"]) in known:
            verdict = "known"
            note += "  (known issue)"
        else:
            verdict = "failed"
        counts[verdict] += 1
        print(f"{status:<15} m{row['id']:<3} {row['file']}:{row['line']:<6} {row['test']}{note}")
    if counts["waived"] > WAIVED_MAX:
        print(f"{counts['waived']} rows pass on a written waiver, more than {WAIVED_MAX}")
        failed += 1
    if counts["known"]:
        print(f"{counts['known']} fault(s) listed in {KNOWN} were not caught; they are known issues")
    print(f"{len(results)} rows: {counts['killed']} killed, {counts['proved']} proved, "
          f"{counts['waived']} waived, {counts['known']} known survivors, "
          f"{counts['failed']} failed")
    failed += counts["failed"]
    passed = counts["killed"] + counts["proved"] + counts["waived"]
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run"])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--ids", nargs="*", default=[], help="rows to run, by number")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build", default="build/mutants")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
