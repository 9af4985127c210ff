#!/usr/bin/env python3
# =============================================================================
# asrc_model_thdn.py : THD+N table of the bit-exact converter model
# =============================================================================
"""Runs the model on the stimulus of the THD+N testbenches and prints the
THD+N of every measured channel, with the rms timing error of its output
positions against the exact event times over the record and over its
second half. With --exact the direct form
interpolates at the exact positions instead of the loop's, which leaves
the error of the filters alone."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import asrc_model as am  # noqa: E402
import asrc_stim as st  # noqa: E402
import asrc_thdn as th  # noqa: E402

# =============================================================================
# Records and event clocks of the measurement scenarios
# =============================================================================
RECORD_START = 2048
RECORD = 8192
LENGTH = RECORD_START + RECORD + 400

P44 = st.CLOCK / 44100.0
P48_SLOW = 7500.0 * (1.0 + 3e-6)
P48_FAST = 7500.0 / (1.0 + 1e-4)

# test, channels and their tones, output rate, and the exact input and
# output clocks (start, period) of the direct-form channels
RUNS = (
    ("44.1 to 48 kHz", "tb_asrc_thdn", None, st.THDN_UP, 48000.0, (1000, P44), (333, P48_SLOW)),
    ("48 to 44.1 kHz", "tb_asrc_thdn", None, st.THDN_DOWN, 44100.0, (333, P48_SLOW), (1000, P44)),
    ("48 to 48 kHz +100 ppm", "tb_asrc_thdn_near", LENGTH, st.NEAR_TONES, 48000.0,
     (1000, 7500.0), (333, P48_FAST)),
    ("96 to 48 kHz", "tb_asrc_thdn_high", LENGTH, ((0, 1000.0),), 48000.0, None, None),
    ("192 to 48 kHz", "tb_asrc_thdn_high", LENGTH, ((4, 1000.0),), 48000.0, None, None),
    ("48 to 96 kHz", "tb_asrc_thdn_high", LENGTH, ((8, 1000.0),), 96000.0,
     (333, P48_FAST), (1000, st.CLOCK / 96000.0)),
    ("48 to 192 kHz", "tb_asrc_thdn_high", LENGTH, ((12, 1000.0),), 192000.0,
     (333, P48_FAST), (1500, st.CLOCK / 192000.0)),
)


# =============================================================================
# Exact positions
# =============================================================================
class Positions:
    """Records the loop's position at every direct-form interpolation and,
    with exact set, interpolates at the exact position instead."""

    def __init__(self, exact):
        self.exact = exact
        self.clocks = {}
        self.errors = {}
        self.interpolate = am.Channel.interpolate

    def ideal(self, ch):
        (in_start, in_period), (out_start, out_period) = self.clocks[ch.index]
        out_time = out_start + out_period * (ch.events_out - 1)
        return (out_time - in_start) / in_period - am.DELAY

    def hook(self):
        positions = self

        def interpolate(ch):
            if ch.index not in positions.clocks or ch.state != am.LOCKED:
                return positions.interpolate(ch)
            ideal = positions.ideal(ch)
            fixed = int(round(ideal * 2 ** 32)) & am.M48
            error = am.signed(ch.pos - fixed, 48) / 2 ** 32
            positions.errors.setdefault(ch.index, []).append(
                (ch.events_out - 1, error * positions.clocks[ch.index][0][1] / st.CLOCK))
            if not positions.exact:
                return positions.interpolate(ch)
            kept = ch.pos
            ch.pos = fixed
            value = positions.interpolate(ch)
            ch.pos = kept
            return value

        am.Channel.interpolate = interpolate

    def rms(self, channel, start=RECORD_START, count=RECORD):
        """rms timing error in seconds from output start on, its mean
        removed."""
        errors = [e for n, e in self.errors.get(channel, ()) if start <= n < start + count]
        return float(np.std(errors)) if len(errors) > count // 2 else None


# =============================================================================
# Table
# =============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gain-cfg", type=lambda v: int(v, 0), default=None,
                        help="GAIN_CFG in place of the reset value")
    parser.add_argument("--exact", action="store_true",
                        help="direct-form interpolation at the exact positions")
    parser.add_argument("--only", default=None, help="configurations whose label contains this")
    args = parser.parse_args()

    if args.gain_cfg is not None:
        reset = am.Config.__init__

        def config_init(cfg):
            reset(cfg)
            cfg.gain_cfg = args.gain_cfg
        am.Config.__init__ = config_init

    positions = Positions(args.exact)
    positions.hook()
    print("GAIN_CFG 0x%08x, %s positions, THD+N over 20 Hz to 20 kHz on %d output samples from %d"
          % (am.Config().gain_cfg, "exact" if args.exact else "loop", RECORD, RECORD_START))
    print("%-24s %8s %8s %10s %10s %10s" % ("Conversion", "Tone", "Level", "THD+N", "Timing", "2nd half"))

    failed = False
    runs = [run for run in RUNS if not args.only or args.only in run[0]]
    built = {}
    for label, test, length, tones, rate, in_clock, out_clock in runs:
        key = (test, length)
        if key not in built:
            # every direct-form channel of the run is recorded while it is built
            positions.clocks = {entry[0]: (other[5], other[6]) for other in runs
                                if (other[1], other[2]) == key and other[5] is not None
                                for entry in other[3]}
            positions.errors = {}
            built[key] = (st.build(test, length=length), positions.errors)
        stim, errors = built[key]
        positions.errors = errors
        for entry in tones:
            channel, freq = entry[0], entry[1]
            words = stim.unit.drained[channel]
            samples = np.array([am.signed(w >> 8, 24) for w, _ in words], dtype=np.float64)
            if len(samples) < RECORD_START + RECORD:
                print("%-24s %6g Hz: %d samples, %d needed" % (label, freq, len(samples), RECORD_START + RECORD))
                failed = True
                continue
            value, _, level = th.thdn(samples[RECORD_START:RECORD_START + RECORD] / float(1 << 23), rate)
            timing = ""
            for start, count in ((RECORD_START, RECORD), (RECORD_START + RECORD // 2, RECORD // 2)):
                rms = positions.rms(channel, start, count)
                timing += "%7.1f ps" % (rms * 1e12) if rms is not None else "%10s" % "-"
            print("%-24s %5g Hz %8.2f %7.1f dB %s" % (label, freq, level, value, timing), flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
