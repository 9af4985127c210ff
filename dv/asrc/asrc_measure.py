#!/usr/bin/env python3
# =============================================================================
# asrc_measure.py : converter THD+N, relock time and lane load from the RTL
# =============================================================================
"""Runs the measurement testbenches of the converter in the simulator and
prints each figure against its target. THD+N is computed from the samples
that the RTL delivered (the testbench also compares them with the model),
and is cross-checked on the same input by SciPy's resample_poly at 160/147,
by the bit-exact model and by the ideal resampler, and from 48 to 44.1 kHz
by resample_poly at 147/160. Tones of 10 and 19 kHz, and 1 kHz from 96 and
192 kHz, are reported without a target. Any run, file or figure that is
missing fails the target."""

import argparse
import os
import re
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)

import asrc_ideal  # noqa: E402
import asrc_model as am  # noqa: E402
import asrc_stim as st  # noqa: E402
import asrc_thdn as th  # noqa: E402

THDN_LIMIT = -115.0
RELOCK_LIMIT = 4096
LOAD_LIMIT = 50.0

RECORD = 16384
RECORD_START = 2048
HIGH_RECORD = 4096
RELOCK_INPUTS = 1400
OUT_RATE = 48000.0
DOWN_RATE = 44100.0


def run_sim(test, build, extra, log):
    args = ["make", "--no-print-directory", "-C", ROOT, "sim", "TB=asrc/" + test,
            "BUILD=" + build]
    if extra:
        args.append("PLUSARGS=" + " ".join(extra))
    with open(log, "w") as handle:
        result = subprocess.run(args, stdout=handle, stderr=subprocess.STDOUT, check=False)
    return result.returncode == 0


def samples_of(words):
    return np.array([am.signed(w >> 8, 24) for w, _ in words], dtype=np.float64)


def dumped_channels(dump):
    """Output samples of every channel from a testbench dump."""
    table = np.loadtxt(dump, dtype=np.int64, ndmin=2)
    return {int(c): table[table[:, 0] == c, 1] for c in np.unique(table[:, 0])}


def record_thdn(samples, start, length, rate):
    if len(samples) < start + length:
        return None
    return th.thdn(samples[start:start + length] / float(1 << 23), rate)


def run_record(test, build, failures):
    """Runs a THD+N testbench and returns its dump and the model's run."""
    folder = os.path.join(build, "asrc_measure")
    os.makedirs(folder, exist_ok=True)
    dump = os.path.join(folder, test + "_out.txt")
    log = os.path.join(folder, test + ".log")
    if os.path.exists(dump):
        os.remove(dump)
    if not run_sim(test, build, ["+dump=" + dump], log):
        failures.append("%s failed or differed from the model (%s)" % (test, log))
    if not os.path.exists(dump):
        failures.append("%s wrote no output samples" % test)
        return None, None
    return dumped_channels(dump), st.build(test)


def channel_figure(rtl, stim, channel, rate, start, length, failures, label):
    """THD+N of one channel from the RTL's samples, and the model's on the
    same input, which must hold the same samples."""
    got = rtl.get(channel, np.zeros(0))
    model = samples_of(stim.unit.drained[channel])
    value = record_thdn(got, start, length, rate)
    if value is None:
        failures.append("%s: %d samples delivered, %d needed" % (label, len(got), start + length))
        return None
    if len(got) > len(model) or not np.array_equal(model[:len(got)], got):
        failures.append("%s: RTL samples differ from the model" % label)
    return {"rtl": value[0], "freq": value[1], "level": value[2],
            "model": record_thdn(model, start, length, rate)[0]}


def thdn_figures(build, failures):
    rtl, stim = run_record("tb_asrc_thdn", build, failures)
    if rtl is None:
        return None
    figures = {}
    for channel, freq in enumerate(st.THDN_TONES):
        figures[("up", freq)] = channel_figure(rtl, stim, channel, OUT_RATE, RECORD_START, RECORD,
                                               failures, "%g Hz, 44.1 to 48 kHz" % freq)
        figures[("down", freq)] = channel_figure(rtl, stim, 4 + channel, DOWN_RATE, RECORD_START, RECORD,
                                                 failures, "%g Hz, 48 to 44.1 kHz" % freq)

    # same inputs through resample_poly and, upwards, the ideal resampler
    up_in = samples_of(stim.unit.feed_words[0])
    down_in = samples_of(stim.unit.feed_words[4])
    poly_up = th.polyphase_reference(up_in, 160, 147)
    poly_down = th.polyphase_reference(down_in, 147, 160)
    figures["poly_up"] = record_thdn(poly_up, RECORD_START, RECORD, OUT_RATE)[0]
    figures["poly_down"] = record_thdn(poly_down, RECORD_START, RECORD, DOWN_RATE)[0]
    in_times, out_times = stim.exact_times
    ideal = asrc_ideal.resample(in_times, up_in[:len(in_times)],
                                out_times[RECORD_START:RECORD_START + RECORD], am.DELAY)
    figures["ideal_up"] = th.thdn(ideal / float(1 << 23), OUT_RATE)[0]
    return figures


def high_figures(build, failures):
    rtl, stim = run_record("tb_asrc_thdn_high", build, failures)
    if rtl is None:
        return None
    return {rate: channel_figure(rtl, stim, channel, OUT_RATE, RECORD_START, HIGH_RECORD, failures,
                                 "1 kHz, %d to 48 kHz" % rate)
            for channel, rate in ((8, 96), (12, 192))}


def relock_figures(build, failures):
    folder = os.path.join(build, "asrc_measure")
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "relock.log")
    if not run_sim("tb_asrc_relock", build, ["+irq_log"], log):
        failures.append("relock run failed or differed from the model (%s)" % log)
    run_log = os.path.join(build, "vl", "tb_asrc_relock", "run.log")
    mark = None
    locks = []
    if os.path.exists(run_log):
        for line in open(run_log):
            found = re.match(r"mark 2: output events (\d+) (\d+)", line)
            if found:
                mark = int(found.group(2))
            found = re.match(r"irq: output events (\d+) (\d+)", line)
            if found:
                locks.append(int(found.group(2)))
    after = [count for count in locks if mark is not None and count > mark]
    if mark is None or not after:
        failures.append("relock run: no switch mark or no lock after it")
        return None
    relock = after[0] - mark

    # ramp: output samples from lock to full gain and from unlock to WAIT,
    # from the model that the RTL matched sample by sample
    stim = st.build("tb_asrc_relock", length=RELOCK_INPUTS)
    trace = stim.unit.channels[0].trace
    states = [state for state, _, _ in trace]
    gains = [gain for _, gain, _ in trace]
    locked = [i for i in range(1, len(states)) if states[i] == "LOCKED" and states[i - 1] != "LOCKED"]
    ramp_up = None
    if len(locked) >= 2:
        first = locked[1]
        full = next((i for i in range(first, len(gains)) if gains[i] == am.UNITY), None)
        ramp_up = None if full is None else full - first + 1
    mute = [i for i in range(1, len(states)) if states[i] in ("MUTE", "HOLD") and states[i - 1] == "LOCKED"]
    ramp_down = None
    if mute:
        zero = next((i for i in range(mute[0], len(gains)) if gains[i] == 0), None)
        ramp_down = None if zero is None else zero - mute[0] + 1
    model_relock = None
    history = stim.unit.channels[0].history
    locks_model = [h[0] for h in history if h[2] == "LOCKED"]
    if len(locks_model) >= 2:
        model_relock = locks_model[1]
    return {"relock": relock, "mark": mark, "lock": after[0], "ramp_up": ramp_up,
            "ramp_down": ramp_down, "model_lock": model_relock}


def load_figures(build, failures):
    folder = os.path.join(build, "asrc_measure")
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "full.log")
    if not run_sim("tb_asrc_full", build, [], log):
        failures.append("sixteen-channel run failed (%s)" % log)
    run_log = os.path.join(build, "vl", "tb_asrc_full", "run.log")
    if not os.path.exists(run_log):
        failures.append("sixteen-channel run left no log")
        return None
    for line in open(run_log):
        found = re.match(r"lane load: LANE_BUSY0 (\d+) LANE_BUSY1 (\d+) CYCLES (\d+)", line)
        if found:
            busy0, busy1, cycles = (int(v) for v in found.groups())
            return {"busy0": busy0, "busy1": busy1, "cycles": cycles,
                    "load": 100.0 * (busy0 + busy1) / (2.0 * cycles)}
    failures.append("sixteen-channel run printed no lane load")
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--only", choices=["thdn", "high", "relock", "load"], default=None)
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    failures = []
    rows = []

    if args.only in (None, "load"):
        load = load_figures(build, failures)
        if load:
            ok = load["load"] <= LOAD_LIMIT
            rows.append(("MAC lane load, 16 channels at 96 kHz", "%.2f %% of two lanes"
                         " (LANE_BUSY0 %d, LANE_BUSY1 %d, CYCLES %d)"
                         % (load["load"], load["busy0"], load["busy1"], load["cycles"]),
                         "at most 50 %", ok))
            if not ok:
                failures.append("lane load above the target")

    if args.only in (None, "relock"):
        relock = relock_figures(build, failures)
        if relock:
            ok = relock["relock"] <= RELOCK_LIMIT
            rows.append(("Relock after 44.1 to 48 kHz source change",
                         "%d output samples (%.2f ms)" % (relock["relock"],
                                                           1e3 * relock["relock"] / OUT_RATE),
                         "at most 4,096 output samples", ok))
            rows.append(("Ramp down on unlock, ramp up after lock",
                         "%s and %s output samples" % (relock["ramp_down"], relock["ramp_up"]),
                         "reported", relock["ramp_up"] is not None))
            if relock["ramp_up"] is None or relock["ramp_down"] is None:
                failures.append("ramp times not found in the model trace")
            if not ok:
                failures.append("relock above the target")

    if args.only in (None, "thdn"):
        thdn = thdn_figures(build, failures)
        if thdn:
            for direction, name, limit in (("up", "44.1 to 48 kHz", THDN_LIMIT), ("down", "48 to 44.1 kHz", THDN_LIMIT)):
                for freq in st.THDN_TONES:
                    figure = thdn[(direction, freq)]
                    if figure is None:
                        continue
                    target = freq == 1000.0
                    ok = figure["rtl"] < limit if target else True
                    rows.append(("THD+N, %g kHz at %.2f dBFS, %s, RTL" % (freq / 1000.0, figure["level"], name),
                                 "%.1f dB (model %.1f dB)" % (figure["rtl"], figure["model"]),
                                 "below -115 dB" if target else "none", ok))
                    if not ok:
                        failures.append("THD+N, 1 kHz, %s above the target" % name)
            rows.append(("  1 kHz, 44.1 to 48 kHz, ideal resampler", "%.1f dB" % thdn["ideal_up"], "", True))
            rows.append(("  1 kHz, 44.1 to 48 kHz, resample_poly 160/147", "%.1f dB" % thdn["poly_up"], "", True))
            rows.append(("  1 kHz, 48 to 44.1 kHz, resample_poly 147/160", "%.1f dB" % thdn["poly_down"], "", True))

    if args.only in (None, "high"):
        high = high_figures(build, failures)
        if high:
            for rate, figure in sorted(high.items()):
                if figure is None:
                    continue
                rows.append(("THD+N, 1 kHz at %.2f dBFS, %d to 48 kHz, RTL" % (figure["level"], rate),
                             "%.1f dB (model %.1f dB)" % (figure["rtl"], figure["model"]), "none", True))

    print("%-48s %-52s %s" % ("Figure", "Measured", "Target"))
    for name, value, target, ok in rows:
        print("%-48s %-52s %s%s" % (name, value, target, "" if ok else "  (not met)"))
    for text in failures:
        print("FAILED: " + text)
    print("%d passed, %d failed" % (sum(1 for r in rows if r[3]), len(failures)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
