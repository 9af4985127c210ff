#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : slack, DRC and equivalence table of laid-out units
# =============================================================================
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
ENDPOINT = re.compile(r"^(\S+(?: \(\S+\))?)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$")
SKIPPED = re.compile(r"^(|(max_delay/setup|min_delay/hold) group \S+( delay)?|\s*Required\s+Actual|"
                     r"Endpoint\s+Delay\s+Delay\s+Slack|-+|No paths found\.)$")
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
# units whose constraints bound paths between the core clock and the serial
# clocks, reported each way at every corner
CROSSING_UNITS = ("tdm",)


class Miss(Exception):
    pass


def sections(path):
    if not path.is_file():
        raise Miss(f"{path} is missing")
    found, title = {}, None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            title = line[3:].strip()
            found[title] = []
        elif title is None:
            raise Miss(f"{path}: line before the first section: {line!r}")
        else:
            found[title].append(line.rstrip())
    if "end" not in found:
        raise Miss(f"{path} ends before its last section")
    return found


def slacks(found, title, path):
    if title not in found:
        raise Miss(f"{path}: section {title!r} is missing")
    values = []
    for line in found[title]:
        match = ENDPOINT.match(line)
        if match:
            values.append(float(match.group(4)))
        elif not SKIPPED.match(line):
            raise Miss(f"{path}: cannot read {line!r} in {title!r}")
    return values


def unit_figures(build, unit):
    base = build / unit
    report = base / "flow/reports/asap7" / unit / "base/6_corners.rpt"
    found = sections(report)
    rows = []
    for corner in CORNERS:
        row = {"corner": corner}
        for delay, name in (("max", "setup"), ("min", "hold")):
            worst = slacks(found, f"{corner} {delay} worst", report)
            if not worst:
                raise Miss(f"{report}: no {name} path at {corner}")
            failing = slacks(found, f"{corner} {delay} failing", report)
            row[f"{name}_ws"] = min(worst)
            row[f"{name}_tns"] = sum(s for s in failing if s < 0)

        # register-to-register slack is shown beside the table and decides
        # nothing; units without registers have no such path
        internal = slacks(found, f"{corner} max internal", report)
        row["internal"] = min(internal) if internal else None

        row["crossing"] = None
        if unit in CROSSING_UNITS:
            crossing = []
            for direction in ("from clk", "to clk"):
                paths = slacks(found, f"{corner} crossings {direction}", report)
                if not paths:
                    raise Miss(f"{report}: no crossing path {direction} at {corner}")
                crossing += paths
            row["crossing"] = min(crossing)
        rows.append(row)

    routing = {}
    for line in found.get("unrouted nets", []):
        match = re.match(r"^(unrouted|wiring faults) (\d+)$", line)
        if not match:
            raise Miss(f"{report}: cannot read {line!r} in 'unrouted nets'")
        routing[match.group(1)] = int(match.group(2))
    if set(routing) != {"unrouted", "wiring faults"}:
        raise Miss(f"{report}: routing figures are missing")

    route_log = base / "flow/logs/asap7" / unit / "base/5_2_route.log"
    if not route_log.is_file():
        raise Miss(f"{route_log} is missing")
    counts = VIOLATIONS.findall(route_log.read_text())
    if not counts:
        raise Miss(f"{route_log} gives no violation count")

    result = base / "eq/result.txt"
    if not result.is_file():
        raise Miss(f"{result} is missing")
    match = re.match(r"^eq (\d+)$", result.read_text().strip())
    if not match:
        raise Miss(f"{result}: cannot read it")
    equivalence = int(match.group(1))

    times = {}
    time_file = base / "time.txt"
    if not time_file.is_file():
        raise Miss(f"{time_file} is missing")
    for line in time_file.read_text().splitlines():
        match = re.match(r"^(synth|flow|eq) (\d+)$", line)
        if not match:
            raise Miss(f"{time_file}: cannot read {line!r}")
        times[match.group(1)] = int(match.group(2))
    if set(times) != {"synth", "flow", "eq"}:
        raise Miss(f"{time_file}: a step time is missing")

    commits = {}
    commit_file = base / "commit.txt"
    if not commit_file.is_file():
        raise Miss(f"{commit_file} is missing")
    for line in commit_file.read_text().splitlines():
        match = re.match(r"^(synth|flow|eq) ([0-9a-f]+\+?)$", line)
        if not match:
            raise Miss(f"{commit_file}: cannot read {line!r}")
        commits[match.group(1)] = match.group(2)
    if set(commits) != {"synth", "flow", "eq"} or len(set(commits.values())) != 1:
        raise Miss(f"{commit_file}: the steps ran from different commits: {commits}")

    common = {"commit": commits["flow"], "drc": int(counts[-1]), "unrouted": routing["unrouted"] + routing["wiring faults"],
              "eq": equivalence,
              "minutes": sum(times.values()) / 60}
    return [dict(row, **common) for row in rows]


def misses(row):
    found = []
    for name in ("setup_ws", "hold_ws"):
        if row[name] < 0:
            found.append(f"{name.split('_')[0]} slack {row[name]:.1f} ps")
    if row["crossing"] is not None and row["crossing"] < 0:
        found.append(f"crossing slack {row['crossing']:.1f} ps")
    if row["drc"]:
        found.append(f"{row['drc']} DRC violations")
    if row["unrouted"]:
        found.append(f"{row['unrouted']} unrouted or open nets")
    if row["eq"]:
        found.append(f"equivalence exit {row['eq']}")
    if row["commit"].endswith("+"):
        found.append("run from uncommitted changes")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    print(f"{'unit':10} {'corner':6} {'setup WS':>9} {'setup TNS':>10} {'hold WS':>8} {'hold TNS':>9} "
          f"{'DRC':>4} {'unrouted':>8} {'eq':>3} {'minutes':>7} {'reg WS':>7} {'xing WS':>7}  commit")
    failed = []
    for unit in args.units:
        try:
            rows = unit_figures(args.build, unit)
        except Miss as miss:
            print(f"{unit:10} {'-':6} not read: {miss}")
            failed.append(unit)
            continue
        for row in rows:
            internal = "-" if row["internal"] is None else f"{row['internal']:.1f}"
            crossing = "-" if row["crossing"] is None else f"{row['crossing']:.1f}"
            print(f"{unit:10} {row['corner']:6} {row['setup_ws']:9.1f} {row['setup_tns']:10.1f} "
                  f"{row['hold_ws']:8.1f} {row['hold_tns']:9.1f} {row['drc']:4d} {row['unrouted']:8d} "
                  f"{row['eq']:3d} {row['minutes']:7.1f} {internal:>7} {crossing:>7}  {row['commit']}")
            if misses(row):
                print(f"{'':10} {row['corner']:6} miss: {', '.join(misses(row))}")
                failed.append(unit)
    if failed:
        print(f"pnr_report: {len(set(failed))} of {len(args.units)} units fail: {' '.join(sorted(set(failed)))}")
        return 1
    print(f"pnr_report: {len(args.units)} units meet every figure")
    return 0


if __name__ == "__main__":
    sys.exit(main())
