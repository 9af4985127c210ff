#!/usr/bin/env python3
# =============================================================================
# asrc_sweep.py : 1 kHz THD+N over crystal offsets, bit-exact model
# =============================================================================
"""Runs one channel of the bit-exact model on a 1 kHz tone at -1 dBFS
between 44.1 and 48 kHz, both ways, over clock offsets within 100 ppm of
nominal, and prints the THD+N over 20 Hz to 20 kHz of every point and the
worst point of each direction. Event times are whole core cycles, rounded
from the exact instants as in the measurement testbench."""

import argparse
import concurrent.futures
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
START = {44100: 1000.0, 48000: 333.0}
SPAN_PPM = 100.0
COARSE_PPM = 1.0
FINE_PPM = 0.01
FINE_REACH = 2e-3
FRACTIONS = (1, 2, 3, 4)

UP = "44.1 to 48 kHz"
DOWN = "48 to 44.1 kHz"
RATES = {UP: (44100, 48000), DOWN: (48000, 44100)}


def period(rate, ppm):
    """Event period in core cycles of a clock ppm fast."""
    return NOMINAL[rate] / (1.0 + ppm * 1e-6)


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


def run_point(point):
    """THD+N of one direction at one pair of offsets, with the output at
    which the channel locked."""
    direction, ppm_44, ppm_48, gain_cfg, lock_cfg, start = point
    outputs = start + RECORD + TAIL
    in_rate, out_rate = RATES[direction]
    ppm = {44100: ppm_44, 48000: ppm_48}
    unit = model_unit(gain_cfg, lock_cfg)
    ch = unit.channels[0]
    ch.write_ctrl(st.ctrl(True, False, 0, 1))

    out_period = period(out_rate, ppm[out_rate])
    in_period = period(in_rate, ppm[in_rate])
    t_out = st.stamps(START[out_rate], [out_period] * outputs)
    t_in = st.stamps(START[in_rate], [in_period] * (int((t_out[-1] - START[in_rate]) / in_period) + 1))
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
            "lock": lock, "settled": settled, "value": value, "gain_cfg": gain_cfg,
            "lock_cfg": lock_cfg, "samples": np.array(drained, dtype=np.float64)}


# =============================================================================
# Offsets
# =============================================================================
def near_fractions(rate):
    """Offsets within SPAN_PPM at which the period lies on a multiple of
    1/q cycle for q in FRACTIONS, each with the reach of its fine steps."""
    low, high = period(rate, SPAN_PPM), period(rate, -SPAN_PPM)
    found = set()
    for q in FRACTIONS:
        for whole in range(int(math.floor(low * q)), int(math.ceil(high * q)) + 1):
            value = whole / float(q)
            if low <= value <= high:
                found.add(round((NOMINAL[rate] / value - 1.0) * 1e6, 6))
    return sorted(found)


def offsets(rate, fine_ppm, fine_reach_ppm):
    """Coarse steps over the span and fine steps around every offset of a
    near fraction, in ppm."""
    coarse = np.arange(-SPAN_PPM, SPAN_PPM + COARSE_PPM / 2, COARSE_PPM)
    points = set(round(float(p), 6) for p in coarse)
    steps = int(round(fine_reach_ppm / fine_ppm))
    for centre in near_fractions(rate):
        for k in range(-steps, steps + 1):
            value = round(centre + k * fine_ppm, 6)
            if -SPAN_PPM <= value <= SPAN_PPM:
                points.add(value)
    return sorted(points)


def sweep_points(args):
    """Each clock over its offsets with the other nominal, and at the other
    clock's listed offsets."""
    points = []
    reach_44 = args.fine_reach / NOMINAL[44100] * 1e6
    reach_48 = args.fine_reach / NOMINAL[48000] * 1e6
    for direction in (UP, DOWN):
        for other in args.others:
            for ppm in offsets(44100, args.fine, reach_44):
                points.append((direction, ppm, other, args.gain_cfg, args.lock_cfg, args.record_start))
            for ppm in offsets(48000, args.fine, reach_48):
                points.append((direction, other, ppm, args.gain_cfg, args.lock_cfg, args.record_start))
    return sorted(set(points), key=lambda p: (p[0], p[1], p[2]))


# =============================================================================
# RTL match at one pair of offsets
# =============================================================================
MATCH_OUTPUTS = 2400


def match_stim(ppm_44, ppm_48, outputs=MATCH_OUTPUTS):
    """1 kHz from 44.1 to 48 kHz on channel 0 and from 48 to 44.1 kHz on
    channel 4, on the event clocks of one point of the sweep."""
    stim = st.Stim("tb_asrc_thdn")
    p44, p48 = period(44100, ppm_44), period(48000, ppm_48)
    t48 = st.stamps(START[48000], [p48] * outputs)
    t44 = st.stamps(START[44100], [p44] * (int((t48[-1] - START[44100]) / p44) + 1))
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
    stim = match_stim(point["ppm_44"], point["ppm_48"])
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
        single = run_point((direction, point["ppm_44"], point["ppm_48"], point["gain_cfg"],
                            point["lock_cfg"], RECORD_START))["samples"]
        model = result["facts"][channel]["model"] if channel in result["facts"] else np.zeros(0)
        if len(model) == 0 or not np.array_equal(model, single[:len(model)]):
            failures.append("%s: the testbench's model run departs from the sweep's" % direction)
    return checked, failures


# =============================================================================
# Report
# =============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--gain-cfg", type=lambda v: int(v, 0), default=None,
                        help="GAIN_CFG in place of the reset value")
    parser.add_argument("--lock-cfg", type=lambda v: int(v, 0), default=None,
                        help="LOCK_CFG in place of the reset value")
    parser.add_argument("--fine", type=float, default=FINE_PPM, help="fine step, ppm")
    parser.add_argument("--fine-reach", type=float, default=FINE_REACH,
                        help="reach of the fine steps around a near fraction, in cycles of period")
    parser.add_argument("--others", type=float, nargs="+", default=[0.0],
                        help="offsets of the clock not swept, ppm")
    parser.add_argument("--record-start", type=int, default=RECORD_START,
                        help="first output sample of the record")
    parser.add_argument("--point", type=float, nargs=2, default=None, metavar=("PPM_44", "PPM_48"),
                        help="only this pair of offsets, both directions")
    parser.add_argument("--output", default=None, help="file for the table of every point")
    parser.add_argument("--binary", default=None,
                        help="measurement testbench: the RTL is matched to the model at the worst points")
    parser.add_argument("--build", default="build", help="folder of the RTL runs")
    args = parser.parse_args()

    if args.point:
        points = [(d, args.point[0], args.point[1], args.gain_cfg, args.lock_cfg, args.record_start)
                  for d in (UP, DOWN)]
    else:
        points = sweep_points(args)
    cfg = model_unit(args.gain_cfg, args.lock_cfg).cfg
    print("GAIN_CFG 0x%08x LOCK_CFG 0x%08x, 1 kHz at -1 dBFS, THD+N over 20 Hz to 20 kHz "
          "on %d output samples from %d" % (cfg.gain_cfg, cfg.lock_cfg, RECORD, args.record_start))
    print("%d points: each clock from -%g to +%g ppm in steps of %g ppm, and in steps of %g ppm "
          "within %g cycle of period of every period on a multiple of 1/q cycle (q = %s), "
          "with the other clock at %s ppm"
          % (len(points), SPAN_PPM, SPAN_PPM, COARSE_PPM, args.fine, args.fine_reach,
             ", ".join(str(q) for q in FRACTIONS), ", ".join("%g" % o for o in args.others)),
          flush=True)

    began = time.time()
    results = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for result in pool.map(run_point, points, chunksize=4):
            del result["samples"]
            results.append(result)

    lines = []
    for r in results:
        lines.append("%-16s %+12.6f ppm %+12.6f ppm  %14.6f %14.6f  lock %5s  %s"
                     % (r["direction"], r["ppm_44"], r["ppm_48"], r["period_44"], r["period_48"],
                        r["lock"], "%7.1f dB" % r["value"] if r["settled"] else "not settled"))
    if args.output:
        with open(args.output, "w") as handle:
            handle.write("%-16s %16s %16s  %14s %14s\n" % ("Direction", "44.1 kHz offset", "48 kHz offset",
                                                         "44.1 kHz period", "48 kHz period"))
            handle.write("\n".join(lines) + "\n")

    failed = 0
    worst_points = []
    for direction in (UP, DOWN):
        mine = [r for r in results if r["direction"] == direction]
        unsettled = [r for r in mine if not r["settled"]]
        measured = [r for r in mine if r["settled"]]
        misses = [r for r in measured if r["value"] >= LIMIT]
        failed += len(unsettled) + len(misses)
        if measured:
            worst = max(measured, key=lambda r: r["value"])
            worst_points.append(worst)
            print("%s: %d points, worst %.1f dB with 44.1 kHz at %+g ppm (%.6f cycles) and 48 kHz "
                  "at %+g ppm (%.6f cycles); %d at or above %g dB, %d not locked at full gain "
                  "over the record"
                  % (direction, len(mine), worst["value"], worst["ppm_44"], worst["period_44"],
                     worst["ppm_48"], worst["period_48"], len(misses), LIMIT, len(unsettled)))
        else:
            print("%s: %d points, none locked at full gain over the record" % (direction, len(mine)))
        for r in sorted(misses, key=lambda r: -r["value"])[:20]:
            print("  %.1f dB with 44.1 kHz at %+g ppm, 48 kHz at %+g ppm" % (r["value"], r["ppm_44"], r["ppm_48"]))

    # the RTL against the model at each worst point, both directions
    if args.binary:
        binary = os.path.abspath(args.binary)
        for worst in worst_points:
            name = "%+g_%+g" % (worst["ppm_44"], worst["ppm_48"])
            if not os.access(binary, os.X_OK):
                print("RTL match at %s: FAILED, no measurement testbench at %s" % (name, binary))
                failed += 1
                continue
            checked, failures = match_point(worst, binary, os.path.join(os.path.abspath(args.build), name))
            print("RTL match with 44.1 kHz at %+g ppm and 48 kHz at %+g ppm: %s"
                  % (worst["ppm_44"], worst["ppm_48"],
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
