#!/usr/bin/env python3
# =============================================================================
# asrc_measure.py : converter THD+N, relock time and lane load
# =============================================================================
"""Every tone between 44.1 and 48 kHz, both ways, is measured on the
samples that the RTL delivered, each of which the testbench compares with
the bit-exact model. The 1 kHz and 19 kHz tones are cross-checked on the
same input by SciPy's resample_poly (160/147 up, 147/160 down). The other
configurations first run in the RTL, which must match the model sample by
sample over at least MIN_CHECKED output samples of every channel after its
lock, and their figures then come from a longer run of the model on the
same stimulus. Any run, file or figure that is missing fails."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import asrc_ideal  # noqa: E402
import asrc_model as am  # noqa: E402
import asrc_stim as st  # noqa: E402
import asrc_thdn as th  # noqa: E402

# =============================================================================
# Targets, records and event spacing
# =============================================================================
THDN_LIMIT = -110.0
THDN_1K_LIMIT = -115.0
RELOCK_LIMIT = 4096
LOAD_LIMIT = 50.0

RECORD = 8192
RECORD_START = 2048
MIN_CHECKED = 2000
CHECKED_LENGTH = 2400
MODEL_LENGTH = RECORD_START + RECORD + 400
RELOCK_INPUTS = 1400

# Each new event instant comes GAP cycles after the previous one. Six
# channels finish their events in about 800 cycles (31 processor cycles
# each, and three jobs of at most 200 cycles on each lane).
GAP = 1000

TONES = (1000.0, 5000.0, 10000.0, 15000.0, 19000.0, 20000.0)
CROSS_TONES = (1000.0, 19000.0)
P44 = st.CLOCK / 44100.0
P48 = 7500.0 * (1.0 + 3e-6)
P48_FAST = 7500.0 / (1.0 + 1e-4)

UP = "44.1 to 48 kHz"
DOWN = "48 to 44.1 kHz"
NEAR = "48 to 48 kHz +100 ppm"

# 96, 192 to 48 kHz and 48 to 96, 192 kHz on one channel of a group each:
# label, input port, output port, input and output rates, form
HIGH = (("96 to 48 kHz", 2, 1, 96000.0, 48000.0, 1),
        ("192 to 48 kHz", 3, 1, 192000.0, 48000.0, 1),
        ("48 to 96 kHz", 1, 2, 48000.0, 96000.0, 0),
        ("48 to 192 kHz", 1, 3, 48000.0, 192000.0, 0))
HIGH_PERIODS = {1: P48_FAST, 2: st.CLOCK / 96000.0, 3: st.CLOCK / 192000.0}
HIGH_STARTS = {1: 333, 2: 1000, 3: 1500}


def limit_of(config, freq):
    if config in (UP, DOWN) and freq == 1000.0:
        return THDN_1K_LIMIT
    return THDN_LIMIT


# =============================================================================
# Stimulus
# =============================================================================
def tone_channels(stim, in_src, out_src, count, rate):
    """One channel per tone, four to a group, all on the same two ports."""
    feeds = [st.tone_words(count, rate, freq) for freq in TONES]
    for group in range((len(feeds) + 3) // 4):
        st.setup_group(stim, group, in_src, out_src, feeds[4 * group:4 * group + 4])
    return list(range(len(feeds)))


def finish(stim, channels, forms):
    stim.check_all(channels)
    stim.end()
    for channel, form in zip(channels, forms):
        st.expect(st.states_of(stim, channel) == ["ACQ", "LOCKED"], "channel %d did not lock once" % channel)
        st.expect(stim.unit.channels[channel].form == form, "channel %d not in form %d" % (channel, form))


def scenario_cross(stim, upward, outputs):
    """Tones converted between 44.1 and 48 kHz on asynchronous event clocks,
    44.1 kHz on port 0 and 48 kHz on port 1."""
    if upward:
        t48 = st.stamps(333, [P48] * outputs)
        t44 = st.stamps(1000, [P44] * int(t48[-1] / P44))
    else:
        t44 = st.stamps(1000, [P44] * outputs)
        t48 = st.stamps(333, [P48] * int(t44[-1] / P48))
    stim.exact_times = (1000 + P44 * np.arange(len(t44)), 333 + P48 * np.arange(len(t48)))
    if upward:
        channels = tone_channels(stim, 0, 1, len(t44) + 8, 44100)
    else:
        channels = tone_channels(stim, 1, 0, len(t48) + 8, 48000)
    stim.wait(200)
    stim.run_events(st.port_events(0, t44) + st.port_events(1, t48), gap=GAP)
    finish(stim, channels, [0] * len(channels))


def scenario_near(stim, outputs):
    """Tones converted from 48 kHz on port 0 to an output 100 ppm fast on
    port 1."""
    t_out = st.stamps(333, [P48_FAST] * outputs)
    t_in = st.stamps(1000, [7500.0] * int(t_out[-1] / 7500.0))
    channels = tone_channels(stim, 0, 1, len(t_in) + 8, 48000)
    stim.wait(200)
    stim.run_events(st.port_events(0, t_in) + st.port_events(1, t_out), gap=GAP)
    finish(stim, channels, [0] * len(channels))


def scenario_high(stim, periods):
    """1 kHz from 96 and 192 kHz to 48 kHz and from 48 kHz to 96 and
    192 kHz. The 48 kHz clock runs 100 ppm fast, which keeps the step at a
    ratio of four inside the rated range."""
    t48 = st.stamps(HIGH_STARTS[1], [HIGH_PERIODS[1]] * periods)
    times = {1: t48}
    for port in (2, 3):
        times[port] = st.stamps(HIGH_STARTS[port], [HIGH_PERIODS[port]] * int(t48[-1] / HIGH_PERIODS[port]))
    for group, (_label, in_src, out_src, in_rate, _out_rate, _form) in enumerate(HIGH):
        st.setup_group(stim, group, in_src, out_src, [st.tone_words(len(times[in_src]) + 8, in_rate, 1000.0)])
    stim.wait(200)
    stim.run_events([e for port in (1, 2, 3) for e in st.port_events(port, times[port])], gap=GAP)
    finish(stim, [0, 4, 8, 12], [h[5] for h in HIGH])


def build_stim(run, length=None):
    """The stimulus of a run, with the model run over it."""
    if run in ("up", "down"):
        stim = st.Stim("tb_asrc_thdn")
        scenario_cross(stim, run == "up", length or RECORD_START + RECORD + 128)
        return stim
    if run == "near":
        stim = st.Stim("tb_asrc_thdn")
        scenario_near(stim, length or CHECKED_LENGTH)
        return stim
    if run == "high":
        stim = st.Stim("tb_asrc_thdn")
        scenario_high(stim, length or CHECKED_LENGTH)
        return stim
    if run == "relock":
        return st.build("tb_asrc_relock", length=RELOCK_INPUTS)
    return st.build("tb_asrc_full")


# =============================================================================
# Runs
# =============================================================================
def samples_of(words):
    return np.array([am.signed(w >> 8, 24) for w, _ in words], dtype=np.float64)


def dumped_channels(dump):
    table = np.loadtxt(dump, dtype=np.int64, ndmin=2)
    if table.size == 0:
        return {}
    return {int(c): table[table[:, 0] == c, 1].astype(np.float64) for c in np.unique(table[:, 0])}


def channel_facts(stim):
    """What the parent needs of a model run: samples, lock and gain trace
    of every channel that played."""
    facts = {}
    for ch in stim.unit.channels:
        if not stim.unit.drained[ch.index]:
            continue
        facts[ch.index] = {
            "model": samples_of(stim.unit.drained[ch.index]),
            "history": list(ch.history),
            "states": [state for state, _, _ in ch.trace],
            "gains": np.array([gain for _, gain, _ in ch.trace]),
            "feed": samples_of(stim.unit.feed_words[ch.index]),
        }
    return facts


def simulate(run, binary, folder):
    """Builds the stimulus of a run, simulates it and returns the model's
    and the RTL's samples."""
    began = time.time()
    stim = build_stim(run)
    stim.write_files(folder)
    dump = os.path.join(folder, "out.txt")
    log = os.path.join(folder, "run.log")
    if os.path.exists(dump):
        os.remove(dump)
    modelled = time.time() - began
    args = [binary, "+seed=1", "+stim=" + folder, "+dump=" + dump]
    if run == "relock":
        args.append("+irq_log")
    with open(log, "w") as handle:
        code = subprocess.run(args, cwd=folder, stdout=handle, stderr=subprocess.STDOUT, check=False).returncode
    text = open(log).read()
    result = {"run": run, "log": log, "passed": code == 0 and re.search(r"^TEST PASSED", text, re.M) is not None,
              "text": text, "facts": channel_facts(stim), "rtl": None,
              "exact_times": getattr(stim, "exact_times", None),
              "model_time": modelled, "sim_time": time.time() - began - modelled}
    found = re.search(r"^(\d+) cycles, (\d+) errors", text, re.M)
    result["cycles"] = int(found.group(1)) if found else None
    if os.path.exists(dump):
        result["rtl"] = dumped_channels(dump)
    return result


def model_run(run):
    began = time.time()
    stim = build_stim(run, MODEL_LENGTH)
    return {"run": run, "facts": channel_facts(stim), "model_time": time.time() - began}


# =============================================================================
# Figures
# =============================================================================
def record_of(samples):
    if len(samples) < RECORD_START + RECORD:
        return None
    return samples[RECORD_START:RECORD_START + RECORD] / float(1 << 23)


def settled(fact):
    """The channel locked before the record and played it whole at full
    gain."""
    states = fact["states"][RECORD_START:RECORD_START + RECORD]
    gains = fact["gains"][RECORD_START:RECORD_START + RECORD]
    return len(states) == RECORD and all(s == "LOCKED" for s in states) and bool(np.all(gains == am.UNITY))


def lock_output(fact):
    for outs, _ins, name in fact["history"]:
        if name == "LOCKED":
            return outs
    return None


def compare(label, result, channel, failures, minimum):
    """The RTL's samples of a channel against the model's, and how many
    were compared after the lock."""
    fact = result["facts"].get(channel)
    got = (result["rtl"] or {}).get(channel, np.zeros(0))
    if fact is None:
        failures.append("%s: the model played no sample" % label)
        return None
    model = fact["model"]
    if len(got) != len(model) or not np.array_equal(model, got):
        same = next((i for i in range(min(len(got), len(model))) if got[i] != model[i]), min(len(got), len(model)))
        failures.append("%s: RTL gave %d samples, model %d, equal up to sample %d"
                        % (label, len(got), len(model), same))
        return None
    lock = lock_output(fact)
    if lock is None:
        failures.append("%s: no lock" % label)
        return None
    if len(got) - lock < minimum:
        failures.append("%s: %d samples checked after lock, %d needed" % (label, len(got) - lock, minimum))
        return None
    return len(got) - lock


def rtl_figures(results, failures):
    figures = []
    for run, config, rate, up, down in (("up", UP, 48000.0, 160, 147), ("down", DOWN, 44100.0, 147, 160)):
        result = results[run]
        if not result["passed"]:
            failures.append("%s: RTL run failed (%s)" % (config, result["log"]))
        for channel, freq in enumerate(TONES):
            label = "%g kHz, %s" % (freq / 1000.0, config)
            checked = compare(label, result, channel, failures, MIN_CHECKED)
            fact = result["facts"].get(channel)
            if checked is None or not settled(fact):
                if checked is not None:
                    failures.append("%s: not locked at full gain over the record" % label)
                continue
            value = th.thdn(record_of(result["rtl"][channel]), rate)
            figure = {"config": config, "freq": freq, "value": value[0], "level": value[2],
                      "source": "RTL", "checked": checked}
            if freq in CROSS_TONES:
                poly, edge = th.polyphase_reference(fact["feed"], up, down, rate * down / up)
                if len(poly) < RECORD_START + RECORD + edge:
                    failures.append("%s: resample_poly record reaches its end" % label)
                else:
                    figure["poly"] = th.thdn(record_of(poly), rate)[0]
            if run == "up" and freq == 1000.0:
                in_times, out_times = result["exact_times"]
                ideal = asrc_ideal.resample(in_times, fact["feed"][:len(in_times)],
                                            out_times[RECORD_START:RECORD_START + RECORD],
                                            am.DELAY + am.HB_MID + 0.5)
                figure["ideal"] = th.thdn(ideal / float(1 << 23), rate)[0]
            figures.append(figure)
    return figures


def checked_figures(results, models, failures):
    figures = []
    for run, channels in (("near", [(NEAR, c, f, 48000.0) for c, f in enumerate(TONES)]),
                          ("high", [(h[0], 4 * g, 1000.0, h[4]) for g, h in enumerate(HIGH)])):
        result = results[run]
        run_ok = result["passed"]
        if not run_ok:
            failures.append("%s: RTL run failed (%s)" % (run, result["log"]))
        long_run = models[run]["facts"]
        for config, channel, freq, rate in channels:
            label = "%g kHz, %s" % (freq / 1000.0, config)
            checked = compare(label, result, channel, failures, MIN_CHECKED)
            short = result["facts"].get(channel)
            longer = long_run.get(channel)
            if short is None or longer is None:
                failures.append("%s: no model samples" % label)
                continue
            if not np.array_equal(longer["model"][:len(short["model"])], short["model"]):
                failures.append("%s: the long model run departs from the checked one" % label)
                checked = None
            samples = record_of(longer["model"])
            if samples is None or not settled(longer):
                failures.append("%s: model run too short or not locked at full gain over the record" % label)
                continue
            value = th.thdn(samples, rate)
            figures.append({"config": config, "freq": freq, "value": value[0], "level": value[2],
                            "source": "model" if run_ok and checked is not None else "model, RTL check failed",
                            "checked": checked})
    return figures


def relock_figures(result, failures):
    if not result["passed"]:
        failures.append("relock run failed or differed from the model (%s)" % result["log"])
    mark = None
    locks = []
    for line in result["text"].splitlines():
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

    # ramps from the model trace that the RTL matched sample by sample
    fact = result["facts"][0]
    states, gains = fact["states"], fact["gains"]
    locked = [i for i in range(1, len(states)) if states[i] == "LOCKED" and states[i - 1] != "LOCKED"]
    ramp_up = None
    if len(locked) >= 2:
        full = next((i for i in range(locked[1], len(gains)) if gains[i] == am.UNITY), None)
        ramp_up = None if full is None else full - locked[1] + 1
    mute = [i for i in range(1, len(states)) if states[i] in ("MUTE", "HOLD") and states[i - 1] == "LOCKED"]
    ramp_down = None
    if mute:
        zero = next((i for i in range(mute[0], len(gains)) if gains[i] == 0), None)
        ramp_down = None if zero is None else zero - mute[0] + 1
    return {"relock": after[0] - mark, "ramp_up": ramp_up, "ramp_down": ramp_down}


def load_figures(result, failures):
    if not result["passed"]:
        failures.append("sixteen-channel run failed (%s)" % result["log"])
    for line in result["text"].splitlines():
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
        limit = limit_of(figure["config"], figure["freq"])
        ok = figure["value"] < limit and figure["source"] in ("RTL", "model")
        name = "THD+N, %g kHz at %.2f dBFS, %s" % (figure["freq"] / 1000.0, figure["level"], figure["config"])
        measured = "%.1f dB (%s, %s checked)" % (figure["value"], figure["source"], figure["checked"])
        rows.append((name, measured, "below %g dB" % limit, ok))
        if not ok:
            failures.append("%s: %s against %g dB" % (name, measured, limit))
        for key, text in (("poly", "resample_poly %s" % ("160/147" if figure["config"] == UP else "147/160")),
                          ("ideal", "ideal resampler")):
            if key in figure:
                rows.append(("  same input, %s" % text, "%.1f dB" % figure[key], "", True))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--binary", required=True, help="the measurement testbench")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--only", choices=["thdn", "checked", "relock", "load"], default=None)
    args = parser.parse_args()
    build = os.path.join(os.path.abspath(args.build), "asrc_measure")
    binary = os.path.abspath(args.binary)
    if not os.access(binary, os.X_OK):
        print("FAILED: no measurement testbench at %s" % binary)
        return 1
    wanted = {"thdn": ["up", "down"], "checked": ["high", "near"], "relock": ["relock"], "load": ["load"]}
    runs = wanted[args.only] if args.only else ["up", "down", "high", "near", "relock", "load"]
    models = [run for run in ("high", "near") if run in runs]

    # the longest runs first, at most args.jobs at once
    began = time.time()
    results = {}
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        pending = {pool.submit(simulate, run, binary, os.path.join(build, run)): ("sim", run) for run in runs[:2]}
        pending.update({pool.submit(model_run, run): ("model", run) for run in models})
        pending.update({pool.submit(simulate, run, binary, os.path.join(build, run)): ("sim", run)
                        for run in runs[2:]})
        for future in concurrent.futures.as_completed(pending):
            kind, run = pending[future]
            results[(kind, run)] = future.result()
            done = results[(kind, run)]
            print("%s %s: model %.0f s%s" % (kind, run, done["model_time"],
                  "" if kind == "model" else ", simulation %.0f s, %s cycles, %s"
                  % (done["sim_time"], done["cycles"], "passed" if done["passed"] else "FAILED")), flush=True)
    sims = {run: results[("sim", run)] for run in runs}
    failures = []
    rows = []

    if "load" in runs:
        load = load_figures(sims["load"], failures)
        if load:
            ok = load["load"] <= LOAD_LIMIT
            rows.append(("MAC lane load, 16 channels at 96 kHz", "%.2f %% of two lanes"
                         " (LANE_BUSY0 %d, LANE_BUSY1 %d, CYCLES %d)"
                         % (load["load"], load["busy0"], load["busy1"], load["cycles"]),
                         "at most 50 %", ok))
            if not ok:
                failures.append("lane load above the target")

    if "relock" in runs:
        relock = relock_figures(sims["relock"], failures)
        if relock:
            ok = relock["relock"] <= RELOCK_LIMIT
            rows.append(("Relock after 44.1 to 48 kHz source change",
                         "%d output samples (%.2f ms)" % (relock["relock"], 1e3 * relock["relock"] / 48000.0),
                         "at most 4,096 output samples", ok))
            rows.append(("Ramp down on unlock, ramp up after lock",
                         "%s and %s output samples" % (relock["ramp_down"], relock["ramp_up"]),
                         "reported", relock["ramp_up"] is not None))
            if relock["ramp_up"] is None or relock["ramp_down"] is None:
                failures.append("ramp times not found in the model trace")
            if not ok:
                failures.append("relock above the target")

    if "up" in runs:
        thdn_rows(rtl_figures(sims, failures), rows, failures)
    if "near" in runs:
        thdn_rows(checked_figures(sims, {run: results[("model", run)] for run in models}, failures),
                  rows, failures)

    lines = ["%-52s %-44s %s" % ("Figure", "Measured", "Target")]
    for name, value, target, ok in rows:
        lines.append("%-52s %-44s %s%s" % (name, value, target, "" if ok else "  (not met)"))
    lines += ["FAILED: " + text for text in failures]
    lines.append("%d passed, %d failed, %.0f s" % (sum(1 for r in rows if r[3]), len(failures), time.time() - began))
    with open(os.path.join(build, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
