#!/usr/bin/env python3
# =============================================================================
# asrc_measure.py : converter THD+N, relock time and lane load
# =============================================================================
"""Runs the measurement testbenches of the converter in the simulator and
prints each figure against its target, with the source of the figure.

The tones between 44.1 and 48 kHz, both ways, are measured on the samples
that the RTL delivered, every one of which the testbench compares with the
bit-exact model. The 1 kHz and 19 kHz tones are cross-checked on the same
input by SciPy's resample_poly (160/147 up, 147/160 down). The other
configurations first run in the RTL, which must match the model sample by
sample over at least MIN_CHECKED output samples of every measured channel
after its lock, and their figures then come from a longer run of the model
on the same stimulus. Any run, file or figure that is missing fails."""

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

# =============================================================================
# Targets and record sizes
# =============================================================================
THDN_LIMIT = -110.0
THDN_1K_LIMIT = -115.0
RELOCK_LIMIT = 4096
LOAD_LIMIT = 50.0

RECORD = 8192
RECORD_START = 2048
MODEL_RECORD = 8192
MIN_CHECKED = 2000
RELOCK_INPUTS = 1400
UP_RATE = 48000.0
DOWN_RATE = 44100.0

# model runs of the checked configurations, in 48 kHz output events
MODEL_LENGTH = RECORD_START + MODEL_RECORD + 400

# figures with a target, by configuration label
TARGETS = {
    ("44.1 to 48 kHz", 1000.0): THDN_1K_LIMIT,
    ("48 to 44.1 kHz", 1000.0): THDN_1K_LIMIT,
}


def limit_of(config, freq, level):
    if abs(level + 1.0) > 0.5:
        return None
    if (config, freq) in TARGETS:
        return TARGETS[(config, freq)]
    if config in ("44.1 to 48 kHz", "48 to 44.1 kHz", "48 to 48 kHz +100 ppm"):
        return THDN_LIMIT
    if freq == 1000.0:
        return THDN_LIMIT
    return None


# =============================================================================
# Simulation runs
# =============================================================================
MAKE_ARGS = []


def run_sim(test, build, extra, log):
    args = ["make", "--no-print-directory", "-C", ROOT, "sim", "TB=asrc/" + test,
            "BUILD=" + build] + MAKE_ARGS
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
    if table.size == 0:
        return {}
    return {int(c): table[table[:, 0] == c, 1] for c in np.unique(table[:, 0])}


def record_thdn(samples, start, length, rate):
    if len(samples) < start + length:
        return None
    return th.thdn(samples[start:start + length] / float(1 << 23), rate)


def run_record(test, build, failures):
    """Runs a model-checked testbench with a dump of its output samples and
    returns the dump and the model's run of the same script."""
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


def lock_output(stim, channel):
    """Output events of a channel up to its first lock, or None."""
    for outs, _ins, name in stim.unit.channels[channel].history:
        if name == "LOCKED":
            return outs
    return None


# =============================================================================
# THD+N measured on the RTL's samples
# =============================================================================
def rtl_figures(build, failures):
    rtl, stim = run_record("tb_asrc_thdn", build, failures)
    if rtl is None:
        return None
    figures = []
    for config, table, rate in (("44.1 to 48 kHz", st.THDN_UP, UP_RATE),
                                ("48 to 44.1 kHz", st.THDN_DOWN, DOWN_RATE)):
        for entry in table:
            channel, freq = entry[0], entry[1]
            got = rtl.get(channel, np.zeros(0))
            model = samples_of(stim.unit.drained[channel])
            label = "%g kHz, %s" % (freq / 1000.0, config)
            value = record_thdn(got, RECORD_START, RECORD, rate)
            if value is None:
                failures.append("%s: %d samples delivered, %d needed" % (label, len(got), RECORD_START + RECORD))
                continue
            if len(got) > len(model) or not np.array_equal(model[:len(got)], got):
                failures.append("%s: RTL samples differ from the model" % label)
            figures.append({"config": config, "freq": freq, "rtl": value[0], "level": value[2],
                            "model": record_thdn(model, RECORD_START, RECORD, rate)[0],
                            "source": "RTL", "test": "tb_asrc_thdn"})

    # the same inputs through resample_poly, and upwards the ideal resampler
    cross = {}
    for config, table, up, down, rate in (("44.1 to 48 kHz", st.THDN_UP, 160, 147, UP_RATE),
                                          ("48 to 44.1 kHz", st.THDN_DOWN, 147, 160, DOWN_RATE)):
        for entry in table:
            if len(entry) > 2 or entry[1] not in (1000.0, 19000.0):
                continue
            source = samples_of(stim.unit.feed_words[entry[0]])
            poly = th.polyphase_reference(source, up, down)
            cross[(config, entry[1])] = record_thdn(poly, RECORD_START, RECORD, rate)[0]
    in_times, out_times = stim.exact_times
    up_in = samples_of(stim.unit.feed_words[0])
    ideal = asrc_ideal.resample(in_times, up_in[:len(in_times)],
                                out_times[RECORD_START:RECORD_START + RECORD], am.DELAY + am.HB_MID + 0.5)
    cross["ideal"] = th.thdn(ideal / float(1 << 23), UP_RATE)[0]
    return figures, cross


# =============================================================================
# THD+N from the model, after the RTL matched it on the same stimulus
# =============================================================================
CHECKED_RUNS = (
    ("tb_asrc_thdn_near", [("48 to 48 kHz +100 ppm", entry[0], entry[1],
                            entry[2] if len(entry) > 2 else -1.0, UP_RATE)
                           for entry in st.NEAR_TONES]),
    ("tb_asrc_thdn_high", [("%g to %g kHz" % (g[2] / 1000.0, g[3] / 1000.0), 4 * index + i, 1000.0,
                            -1.0, g[3]) for index, g in enumerate(st.HIGH_GROUPS) for i in range(4)]),
)


def checked_figures(build, failures):
    figures = []
    for test, channels in CHECKED_RUNS:
        rtl, stim = run_record(test, build, failures)
        checked_ok = rtl is not None
        for config, channel, freq, level, rate in channels:
            label = "%s, channel %d" % (config, channel)
            if rtl is None:
                break
            got = rtl.get(channel, np.zeros(0))
            model = samples_of(stim.unit.drained[channel])
            lock = lock_output(stim, channel)
            if lock is None:
                failures.append("%s: no lock in the checked run" % label)
                checked_ok = False
                continue
            if len(got) > len(model) or not np.array_equal(model[:len(got)], got):
                failures.append("%s: RTL samples differ from the model" % label)
                checked_ok = False
            if len(got) - lock < MIN_CHECKED:
                failures.append("%s: %d samples checked after lock, %d needed"
                                % (label, len(got) - lock, MIN_CHECKED))
                checked_ok = False

        # the longer model run repeats the checked one at its start
        long_run = st.build(test, length=MODEL_LENGTH)
        for config, channel, freq, level, rate in channels:
            short = stim.unit.drained[channel]
            longer = long_run.unit.drained[channel]
            if longer[:len(short) - 8] != short[:len(short) - 8]:
                failures.append("%s, channel %d: the long model run departs from the checked one"
                                % (config, channel))
                checked_ok = False
            value = record_thdn(samples_of(longer), RECORD_START, MODEL_RECORD, rate)
            if value is None:
                failures.append("%s, channel %d: model run too short" % (config, channel))
                continue
            figures.append({"config": config, "freq": freq, "rtl": None, "model": value[0],
                            "level": value[2], "checked": checked_ok,
                            "source": "model" if checked_ok else "model, RTL check failed",
                            "test": test, "channel": channel})
    return figures


# =============================================================================
# Relock and lane load
# =============================================================================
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

    # ramps from the model that the RTL matched sample by sample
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
    return {"relock": relock, "ramp_up": ramp_up, "ramp_down": ramp_down}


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


# =============================================================================
# Report
# =============================================================================
def thdn_rows(figures, rows, failures):
    for figure in figures:
        limit = limit_of(figure["config"], figure["freq"], figure["level"])
        value = figure["rtl"] if figure["rtl"] is not None else figure["model"]
        ok = True if limit is None else value < limit
        if figure["source"].startswith("model") and not figure.get("checked", True):
            ok = False
        name = "THD+N, %g kHz at %.2f dBFS, %s" % (figure["freq"] / 1000.0, figure["level"], figure["config"])
        if figure["rtl"] is not None:
            measured = "%.1f dB (RTL; model %.1f dB)" % (figure["rtl"], figure["model"])
        else:
            measured = "%.1f dB (%s)" % (figure["model"], figure["source"])
        rows.append((name, measured, "none" if limit is None else "below %g dB" % limit, ok))
        if not ok:
            failures.append("%s: %s against %s" % (name, measured, limit))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--only", choices=["thdn", "checked", "relock", "load"], default=None)
    parser.add_argument("--make-arg", action="append", default=[],
                        help="added to every make command, such as VL_FLAGS=...")
    args = parser.parse_args()
    MAKE_ARGS.extend(args.make_arg)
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
                         "%d output samples (%.2f ms)" % (relock["relock"], 1e3 * relock["relock"] / UP_RATE),
                         "at most 4,096 output samples", ok))
            rows.append(("Ramp down on unlock, ramp up after lock",
                         "%s and %s output samples" % (relock["ramp_down"], relock["ramp_up"]),
                         "reported", relock["ramp_up"] is not None))
            if relock["ramp_up"] is None or relock["ramp_down"] is None:
                failures.append("ramp times not found in the model trace")
            if not ok:
                failures.append("relock above the target")

    if args.only in (None, "thdn"):
        result = rtl_figures(build, failures)
        if result:
            figures, cross = result
            thdn_rows(figures, rows, failures)
            for (config, freq), value in sorted(cross.items(), key=lambda item: str(item[0])):
                if config == "ideal":
                    continue
                ratio = "160/147" if config.startswith("44.1") else "147/160"
                rows.append(("  %g kHz, %s, resample_poly %s" % (freq / 1000.0, config, ratio),
                             "%.1f dB" % value, "", True))
            rows.append(("  1 kHz, 44.1 to 48 kHz, ideal resampler", "%.1f dB" % cross["ideal"], "", True))

    if args.only in (None, "checked"):
        thdn_rows(checked_figures(build, failures), rows, failures)

    print("%-56s %-48s %s" % ("Figure", "Measured", "Target"))
    for name, value, target, ok in rows:
        print("%-56s %-48s %s%s" % (name, value, target, "" if ok else "  (not met)"))
    for text in failures:
        print("FAILED: " + text)
    print("%d passed, %d failed" % (sum(1 for r in rows if r[3]), len(failures)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
