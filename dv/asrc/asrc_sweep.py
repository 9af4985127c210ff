#!/usr/bin/env python3
# =============================================================================
# asrc_sweep.py : 1 kHz THD+N over crystal offsets, bit-exact model
# =============================================================================
"""1 kHz THD+N of the bit-exact model between 44.1 and 48 kHz, both ways,
with both event clocks off nominal within 100 ppm. Event times are whole
core cycles, rounded from the exact instants start + k * period as in the
measurement testbench."""

import argparse
import concurrent.futures
import fractions
import math
import os
import re
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import asrc_measure as ms  # noqa: E402
import asrc_model as am  # noqa: E402
import asrc_stim as st  # noqa: E402
import asrc_thdn as th  # noqa: E402

# =============================================================================
# Record, clocks and target
# =============================================================================
LIMIT = -115.0
RECORD = 8192
RECORD_START = 2048
TAIL = 64

NOMINAL = {44100: st.CLOCK / 44100.0, 48000: st.CLOCK / 48000.0}
SPAN_PPM = 100.0

UP = "44.1 to 48 kHz"
DOWN = "48 to 44.1 kHz"
RATES = {UP: (44100, 48000), DOWN: (48000, 44100)}

# =============================================================================
# Sweep plan
# =============================================================================
GRID_PPM = 10.0
FRACTIONS = (1, 2, 3, 4, 5)
BACKGROUNDS = 3
BACKGROUND_SPACING_PPM = 30.0

# Distances from a period on a multiple of 1/q cycle, in cycles times q.
# The rounding error then drifts through 1/q cycle every 1/distance
# events, so one distance gives the same drift rate for every q.
NEAR_WHOLE = (3e-5, 6e-5, 1e-4, 1.5e-4, 2.2e-4, 3.3e-4, 6e-4)
NEAR_HALF = (6e-5, 1.5e-4, 3.3e-4, 6e-4)
NEAR_OTHER = (1e-4, 2.5e-4)
NEAR_BOTH_OTHER = (1.5e-4,)

# start instants of the 44.1 and 48 kHz clocks, cycles
STARTS = ((1000.0, 333.0),
          (1000.25, 333.6),
          (1000.5, 333.25),
          (1000.6, 333.75),
          (1000.75, 333.5),
          (4000.5, 333.0),
          (1000.0, 2500.5),
          (5000.6, 1250.25))
GRID_STARTS = 1
WHOLE_STARTS = 6
HALF_STARTS = 2

# search around the worst points
SEEDS = 6
SEARCH_GAIN = 0.3
SEARCH_QUIET = 2
SEARCH_ROUNDS = 10
SEARCH_PERIOD_STEP = 2e-5
SEARCH_START_STEP = 0.1
STENCIL = ([(s, 0, 0, 0) for s in (-1, 1)] + [(0, s, 0, 0) for s in (-1, 1)] +
           [(0, 0, s, 0) for s in (-1, 1)] + [(0, 0, 0, s) for s in (-1, 1)] +
           [(a, b, 0, 0) for a in (-1, 1) for b in (-1, 1)] +
           [(0, 0, a, b) for a in (-1, 1) for b in (-1, 1)])


def period(rate, ppm):
    """Event period in core cycles of a clock ppm fast."""
    return NOMINAL[rate] / (1.0 + ppm * 1e-6)


def offset(rate, cycles):
    """Offset in ppm of a clock of the given period."""
    return (NOMINAL[rate] / cycles - 1.0) * 1e6


def nearest(cycles):
    """The nearest multiple of 1/q cycle for q in FRACTIONS, the smallest
    q on a tie."""
    best = None
    for q in FRACTIONS:
        value = fractions.Fraction(int(round(cycles * q)), q)
        if best is None or abs(cycles - float(value)) < abs(cycles - float(best)) - 1e-12:
            best = value
    return best


# =============================================================================
# One point
# =============================================================================
UNIT = {}


def model_unit(gain_cfg, lock_cfg):
    if "coef" not in UNIT:
        UNIT["coef"] = am.load_coefficients()
        UNIT["halfband"] = am.load_halfband()
    unit = am.Unit(coef=UNIT["coef"], halfband=UNIT["halfband"])
    if gain_cfg is not None:
        unit.cfg.gain_cfg = gain_cfg
    if lock_cfg is not None:
        unit.cfg.lock_cfg = lock_cfg
    return unit


def make_point(direction, ppm_44, ppm_48, start_44, start_48, args):
    return (direction, round(ppm_44, 6), round(ppm_48, 6), round(start_44, 5), round(start_48, 5),
            args.gain_cfg, args.lock_cfg, args.record_start)


def run_point(point):
    """THD+N of one direction at one pair of offsets and start instants,
    with the output at which the channel locked."""
    direction, ppm_44, ppm_48, start_44, start_48, gain_cfg, lock_cfg, start = point
    outputs = start + RECORD + TAIL
    in_rate, out_rate = RATES[direction]
    ppm = {44100: ppm_44, 48000: ppm_48}
    first = {44100: start_44, 48000: start_48}
    unit = model_unit(gain_cfg, lock_cfg)
    ch = unit.channels[0]
    ch.write_ctrl(st.ctrl(True, False, 0, 1))

    out_period = period(out_rate, ppm[out_rate])
    in_period = period(in_rate, ppm[in_rate])
    t_out = st.stamps(first[out_rate], [out_period] * outputs)
    t_in = st.stamps(first[in_rate], [in_period] * (int((t_out[-1] - first[in_rate]) / in_period) + 1))
    words = st.tone_words(len(t_in) + 8, in_rate, 1000.0)

    # an input and an output event in one cycle are taken input first
    events = sorted([(t, 0) for t in t_in] + [(t, 1) for t in t_out])
    fed = 0
    drained = []
    states = []
    for stamp, kind in events:
        while not ch.in_fifo.full():
            ch.in_fifo.push(*words[fed])
            fed += 1
        if kind == 0:
            ch.input_event(stamp & am.M32)
        else:
            ch.output_event(stamp & am.M32)
            word, _bad, _slot = ch.out_fifo.pop()
            drained.append(am.signed(word >> 8, 24))
            states.append((ch.state, ch.gain))

    lock = next((n for n, (state, _) in enumerate(states) if state == am.LOCKED), None)
    record = states[start:start + RECORD]
    settled = (len(record) == RECORD and
               all(state == am.LOCKED and gain == am.UNITY for state, gain in record))
    value = None
    if settled:
        samples = np.array(drained[start:start + RECORD], dtype=np.float64)
        value = th.thdn(samples / float(1 << 23), out_rate)[0]
    return {"direction": direction, "ppm_44": ppm_44, "ppm_48": ppm_48,
            "period_44": period(44100, ppm_44), "period_48": period(48000, ppm_48),
            "start_44": start_44, "start_48": start_48,
            "lock": lock, "settled": settled, "value": value, "gain_cfg": gain_cfg,
            "lock_cfg": lock_cfg, "samples": np.array(drained, dtype=np.float64)}


# =============================================================================
# Grid and fine points
# =============================================================================
def centres(rate):
    """Periods within SPAN_PPM on a multiple of 1/q cycle, with their q."""
    low, high = period(rate, SPAN_PPM), period(rate, -SPAN_PPM)
    found = {}
    for q in FRACTIONS:
        for whole in range(int(math.floor(low * q)), int(math.ceil(high * q)) + 1):
            value = fractions.Fraction(whole, q)
            if low <= float(value) <= high:
                found[value] = value.denominator
    return sorted(found.items())


def grid_offsets():
    count = int(round(SPAN_PPM / GRID_PPM))
    return [k * GRID_PPM for k in range(-count, count + 1)]


def backgrounds(rate):
    """Grid offsets whose periods lie farthest from every multiple of
    1/q cycle, at least BACKGROUND_SPACING_PPM apart."""
    ranked = sorted(grid_offsets()[1:-1], key=lambda p: -abs(period(rate, p) - float(nearest(period(rate, p)))))
    chosen = []
    for ppm in ranked:
        if all(abs(ppm - other) >= BACKGROUND_SPACING_PPM for other in chosen):
            chosen.append(ppm)
        if len(chosen) == BACKGROUNDS:
            break
    return sorted(chosen)


def plan(q_44, q_48):
    """Distances of each clock from its fraction and the number of start
    instants of a pair of fractions; q is None for an offset off every
    fraction."""
    qs = sorted(q for q in (q_44, q_48) if q is not None)
    if qs == [1, 1]:
        near, starts = (NEAR_WHOLE, NEAR_WHOLE), WHOLE_STARTS
    elif qs == [1, 2]:
        near, starts = tuple(NEAR_WHOLE if q == 1 else NEAR_HALF for q in (q_44, q_48)), HALF_STARTS
    elif qs == [2, 2]:
        near, starts = (NEAR_HALF, NEAR_HALF), 1
    elif len(qs) == 2 and qs[0] <= 2:
        near, starts = (NEAR_OTHER, NEAR_OTHER), 1
    elif len(qs) == 2:
        near, starts = (NEAR_BOTH_OTHER, NEAR_BOTH_OTHER), 1
    else:
        near, starts = tuple(None if q is None else NEAR_HALF if q <= 2 else NEAR_OTHER
                             for q in (q_44, q_48)), 1
    signed = [(0.0,) if n is None else tuple(sorted([-d for d in n] + list(n))) for n in near]
    return signed[0], signed[1], starts


def grid_points(args):
    points = []
    for ppm_44 in grid_offsets():
        for ppm_48 in grid_offsets():
            for start_44, start_48 in STARTS[:GRID_STARTS]:
                for direction in (UP, DOWN):
                    points.append(make_point(direction, ppm_44, ppm_48, start_44, start_48, args))
    return points


def fine_points(args):
    """Both clocks near every pair of fractions, and each clock near its
    fractions with the other off every fraction. Blocks of one start pair
    take the start pairs in turn."""
    sides = {}
    for rate in (44100, 48000):
        sides[rate] = ([(float(value), q) for value, q in centres(rate)] +
                       [(period(rate, ppm), None) for ppm in backgrounds(rate)])
    points = []
    turn = 0
    for centre_44, q_44 in sides[44100]:
        for centre_48, q_48 in sides[48000]:
            if q_44 is None and q_48 is None:
                continue
            near_44, near_48, starts = plan(q_44, q_48)
            for d_44 in near_44:
                for d_48 in near_48:
                    ppm_44 = offset(44100, centre_44 + d_44 / (q_44 or 1))
                    ppm_48 = offset(48000, centre_48 + d_48 / (q_48 or 1))
                    if abs(ppm_44) > SPAN_PPM or abs(ppm_48) > SPAN_PPM:
                        continue
                    if starts == 1:
                        chosen = [STARTS[turn % len(STARTS)]]
                        turn += 1
                    else:
                        chosen = STARTS[:starts]
                    for start_44, start_48 in chosen:
                        for direction in (UP, DOWN):
                            points.append(make_point(direction, ppm_44, ppm_48, start_44, start_48, args))
    return points


# =============================================================================
# Search around the worst points
# =============================================================================
def family(result):
    """Nearest fractions of both periods and the sides of them."""
    key = []
    for rate, cycles in ((44100, result["period_44"]), (48000, result["period_48"])):
        value = nearest(cycles)
        key += [value, cycles > float(value)]
    return tuple(key)


def first_steps(result):
    """Steps of offsets (ppm) and start instants (cycles), finer near a
    fraction 1/q in proportion to 1/q."""
    steps = []
    for rate, cycles in ((44100, result["period_44"]), (48000, result["period_48"])):
        value = nearest(cycles)
        q = value.denominator if abs(cycles - float(value)) * value.denominator < 2e-3 else 1
        steps.append((SEARCH_PERIOD_STEP / q / cycles * 1e6, SEARCH_START_STEP / q))
    return [steps[0][0], steps[1][0], steps[0][1], steps[1][1]]


def worst_of(results, direction):
    measured = [r for r in results if r["direction"] == direction and r["settled"]]
    return max(measured, key=lambda r: r["value"]) if measured else None


def search(results, seen, args, run, log):
    """Compass search from the worst point of each family: each line moves
    to its worst neighbour, or halves its steps when none is worse. A
    direction stops after SEARCH_QUIET rounds that each made its worst
    less than SEARCH_GAIN dB worse."""
    lines = {}
    for direction in (UP, DOWN):
        mine = sorted([r for r in results if r["direction"] == direction and r["settled"]],
                      key=lambda r: -r["value"])
        taken = set()
        lines[direction] = []
        for r in mine:
            if family(r) in taken:
                continue
            taken.add(family(r))
            lines[direction].append({"best": r, "steps": first_steps(r)})
            if len(lines[direction]) == SEEDS:
                break

    quiet = {UP: 0, DOWN: 0}
    rounds = {UP: 0, DOWN: 0}
    while True:
        active = [d for d in (UP, DOWN) if quiet[d] < SEARCH_QUIET and rounds[d] < SEARCH_ROUNDS]
        if not active:
            break
        before = {d: worst_of(results, d)["value"] for d in active}
        batch = []
        owners = {}
        for direction in active:
            for index, line in enumerate(lines[direction]):
                best = line["best"]
                base = (best["ppm_44"], best["ppm_48"], best["start_44"], best["start_48"])
                for move in STENCIL:
                    x = [b + m * s for b, m, s in zip(base, move, line["steps"])]
                    if abs(x[0]) > SPAN_PPM or abs(x[1]) > SPAN_PPM:
                        continue
                    point = make_point(direction, x[0], x[1], x[2], x[3], args)
                    if point in seen:
                        continue
                    seen.add(point)
                    owners.setdefault(point, []).append((direction, index))
                    batch.append(point)
        found = run(batch)
        results.extend(found)
        grouped = {}
        for point, r in zip(batch, found):
            for owner in owners[point]:
                grouped.setdefault(owner, []).append(r)
        for direction in active:
            rounds[direction] += 1
            for index, line in enumerate(lines[direction]):
                measured = [r for r in grouped.get((direction, index), []) if r["settled"]]
                best = max(measured, key=lambda r: r["value"]) if measured else None
                if best is not None and best["value"] > line["best"]["value"] + 0.01:
                    line["best"] = best
                else:
                    line["steps"] = [s / 2.0 for s in line["steps"]]
            after = worst_of(results, direction)["value"]
            quiet[direction] = quiet[direction] + 1 if after - before[direction] < SEARCH_GAIN else 0
            log("  search round %d, %s: worst %.2f dB (%+.2f dB)"
                % (rounds[direction], direction, after, after - before[direction]))
    return rounds


# =============================================================================
# RTL match at one point
# =============================================================================
MATCH_OUTPUTS = 2400


def match_stim(ppm_44, ppm_48, start_44, start_48, outputs=MATCH_OUTPUTS):
    """1 kHz from 44.1 to 48 kHz on channel 0 and from 48 to 44.1 kHz on
    channel 4, on the event clocks of one point of the sweep."""
    stim = st.Stim("tb_asrc_thdn")
    p44, p48 = period(44100, ppm_44), period(48000, ppm_48)
    t48 = st.stamps(start_48, [p48] * outputs)
    t44 = st.stamps(start_44, [p44] * (int((t48[-1] - start_44) / p44) + 1))
    st.setup_group(stim, 0, 0, 1, [st.tone_words(len(t44) + 8, 44100, 1000.0)])
    st.setup_group(stim, 1, 1, 0, [st.tone_words(len(t48) + 8, 48000, 1000.0)])
    stim.wait(200)
    stim.run_events(st.port_events(0, t44) + st.port_events(1, t48), gap=ms.GAP)
    ms.finish(stim, [0, 4], [0, 0])
    return stim


def match_point(point, binary, folder):
    """Simulates the RTL on one point and compares it with the model sample
    by sample. The model run of the testbench must also equal the start of
    the single-channel run that gave the sweep's figure."""
    failures = []
    os.makedirs(folder, exist_ok=True)
    stim = match_stim(point["ppm_44"], point["ppm_48"], point["start_44"], point["start_48"])
    stim.write_files(folder)
    dump = os.path.join(folder, "out.txt")
    log = os.path.join(folder, "run.log")
    if os.path.exists(dump):
        os.remove(dump)
    with open(log, "w") as handle:
        code = subprocess.run([binary, "+seed=1", "+stim=" + folder, "+dump=" + dump], cwd=folder,
                              stdout=handle, stderr=subprocess.STDOUT, check=False).returncode
    text = open(log).read()
    passed = code == 0 and re.search(r"^TEST PASSED", text, re.M) is not None
    if not passed:
        failures.append("RTL run failed (%s)" % log)
    result = {"passed": passed, "log": log, "facts": ms.channel_facts(stim),
              "rtl": ms.dumped_channels(dump) if os.path.exists(dump) else None}
    checked = {}
    for channel, direction in ((0, UP), (4, DOWN)):
        checked[direction] = ms.compare(direction, result, channel, failures, ms.MIN_CHECKED)
        single = run_point((direction, point["ppm_44"], point["ppm_48"], point["start_44"], point["start_48"],
                            point["gain_cfg"], point["lock_cfg"], RECORD_START))["samples"]
        model = result["facts"][channel]["model"] if channel in result["facts"] else np.zeros(0)
        if len(model) == 0 or not np.array_equal(model, single[:len(model)]):
            failures.append("%s: the testbench's model run departs from the sweep's" % direction)
    return checked, failures


# =============================================================================
# Report
# =============================================================================
def describe(r):
    return ("44.1 kHz at %+.6f ppm (%.7f cycles, first event at %.5f), "
            "48 kHz at %+.6f ppm (%.7f cycles, first event at %.5f)"
            % (r["ppm_44"], r["period_44"], r["start_44"], r["ppm_48"], r["period_48"], r["start_48"]))


def write_table(path, results, stages):
    with open(path, "w") as handle:
        handle.write("%-16s %-8s %14s %14s %15s %15s %12s %12s %6s %11s\n"
                     % ("Direction", "Stage", "44.1k ppm", "48k ppm", "44.1k period", "48k period",
                        "44.1k start", "48k start", "Lock", "THD+N dB"))
        for r, stage in zip(results, stages):
            handle.write("%-16s %-8s %+14.6f %+14.6f %15.7f %15.7f %12.5f %12.5f %6s %11s\n"
                         % (r["direction"], stage, r["ppm_44"], r["ppm_48"], r["period_44"], r["period_48"],
                            r["start_44"], r["start_48"], r["lock"],
                            "%.2f" % r["value"] if r["settled"] else "unsettled"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--gain-cfg", type=lambda v: int(v, 0), default=None,
                        help="GAIN_CFG in place of the reset value")
    parser.add_argument("--lock-cfg", type=lambda v: int(v, 0), default=None,
                        help="LOCK_CFG in place of the reset value")
    parser.add_argument("--record-start", type=int, default=RECORD_START,
                        help="first output sample of the record")
    parser.add_argument("--point", type=float, nargs=2, default=None, metavar=("PPM_44", "PPM_48"),
                        help="only this pair of offsets, both directions, no search")
    parser.add_argument("--starts", type=float, nargs=2, default=STARTS[0], metavar=("START_44", "START_48"),
                        help="first event instants of --point, cycles")
    parser.add_argument("--output", default=None, help="file for the table of every point")
    parser.add_argument("--binary", default=None,
                        help="measurement testbench: the RTL is matched to the model at the worst points")
    parser.add_argument("--build", default="build", help="folder of the RTL runs")
    args = parser.parse_args()

    began = time.time()

    def log(text):
        print("%7.0f s  %s" % (time.time() - began, text), flush=True)

    cfg = model_unit(args.gain_cfg, args.lock_cfg).cfg
    print("GAIN_CFG 0x%08x LOCK_CFG 0x%08x, 1 kHz at -1 dBFS, THD+N over 20 Hz to 20 kHz "
          "on %d output samples from %d, target below %g dB" % (cfg.gain_cfg, cfg.lock_cfg, RECORD,
                                                                 args.record_start, LIMIT), flush=True)

    results = []
    stages = []
    seen = set()
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:

        def run(points):
            found = []
            for result in pool.map(run_point, points, chunksize=2):
                del result["samples"]
                found.append(result)
            return found

        def stage(name, points):
            points = [p for p in dict.fromkeys(points) if p not in seen]
            seen.update(points)
            started = time.time()
            found = run(points)
            results.extend(found)
            stages.extend([name] * len(found))
            worst = ", ".join("%s %.2f dB" % (d, worst_of(results, d)["value"])
                              for d in (UP, DOWN) if worst_of(results, d))
            log("%s: %d points in %.0f s (%.2f s a point on %d processes); worst so far %s"
                % (name, len(found), time.time() - started, (time.time() - started) * args.jobs / max(1, len(found)),
                   args.jobs, worst or "none"))

        if args.point:
            stage("point", [make_point(d, args.point[0], args.point[1], args.starts[0], args.starts[1], args)
                            for d in (UP, DOWN)])
            rounds = None
        else:
            print("Grid: both clocks from -%g to +%g ppm in steps of %g ppm, first events at %g and %g cycles"
                  % (SPAN_PPM, SPAN_PPM, GRID_PPM, STARTS[0][0], STARTS[0][1]))
            print("Fine: both clocks near every period on a multiple of 1/q cycle (q = %s), and each near "
                  "its own with the other off every fraction, 44.1 kHz at %s ppm or 48 kHz at %s ppm"
                  % (", ".join(str(q) for q in FRACTIONS),
                     ", ".join("%+g" % p for p in backgrounds(44100)),
                     ", ".join("%+g" % p for p in backgrounds(48000))))
            print("First events (44.1 kHz, 48 kHz): %s" % ", ".join("%g, %g" % s for s in STARTS), flush=True)
            stage("grid", grid_points(args))
            stage("fine", fine_points(args))
            count = len(results)
            rounds = search(results, seen, args, run, log)
            stages.extend(["search"] * (len(results) - count))
            log("search: %d points, %d rounds (%s), %d rounds (%s)"
                % (len(results) - count, rounds[UP], UP, rounds[DOWN], DOWN))

    if args.output:
        write_table(args.output, results, stages)

    failed = 0
    worst_points = []
    print()
    print("%d points, %.0f s" % (len(results), time.time() - began))
    for direction in (UP, DOWN):
        mine = [r for r in results if r["direction"] == direction]
        unsettled = [r for r in mine if not r["settled"]]
        measured = [r for r in mine if r["settled"]]
        misses = [r for r in measured if r["value"] >= LIMIT]
        failed += len(unsettled) + len(misses)
        worst = worst_of(results, direction)
        if worst is None:
            print("%s: %d points, none locked at full gain over the record" % (direction, len(mine)))
            continue
        worst_points.append(worst)
        print("%s: %d points, worst %.2f dB with %s; %d at or above %g dB, %d not locked at full gain "
              "over the record" % (direction, len(mine), worst["value"], describe(worst), len(misses), LIMIT,
                                   len(unsettled)))
        for r in sorted(misses, key=lambda r: -r["value"])[:10]:
            print("  %.2f dB with %s" % (r["value"], describe(r)))

    # the RTL against the model at each worst point, both directions
    if args.binary:
        binary = os.path.abspath(args.binary)
        for worst in worst_points:
            name = "%+.6f_%+.6f_%.5f_%.5f" % (worst["ppm_44"], worst["ppm_48"], worst["start_44"], worst["start_48"])
            if not os.access(binary, os.X_OK):
                print("RTL match at %s: FAILED, no measurement testbench at %s" % (name, binary))
                failed += 1
                continue
            checked, failures = match_point(worst, binary, os.path.join(os.path.abspath(args.build), name))
            print("RTL match at the worst of %s, %s: %s"
                  % (worst["direction"], describe(worst),
                     ", ".join("%s %s outputs after lock" % (d, c) for d, c in checked.items())))
            for text in failures:
                print("  FAILED: " + text)
            failed += len(failures)
    else:
        print("RTL match not run: no measurement testbench given")
    print("%d points, %d failed, %.0f s" % (len(results), failed, time.time() - began))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
