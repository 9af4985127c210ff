#!/usr/bin/env python3
# =============================================================================
# asrc_ideal.py : double-precision band-limited resampler from event times
# =============================================================================
"""Ideal reference of the converter. Every output event time is mapped onto
the input sample axis through the input event times, moved back by the
converter's delay, and the input is interpolated there with a long
Kaiser-windowed sinc whose cutoff follows the lower of the two rates."""

import numpy as np

HALF_TAPS = 256
KAISER_BETA = 16.0


def positions(in_times, out_times):
    """Input sample position of every output time, from the input event
    times by piecewise-linear interpolation (extrapolated at both ends)."""
    in_times = np.asarray(in_times, dtype=np.float64)
    out_times = np.asarray(out_times, dtype=np.float64)
    index = np.arange(len(in_times), dtype=np.float64)
    slot = np.clip(np.searchsorted(in_times, out_times, side="right") - 1, 0, len(in_times) - 2)
    low = in_times[slot]
    high = in_times[slot + 1]
    return index[slot] + (out_times - low) / (high - low)


def interpolate(samples, where, cutoff=0.5):
    """Band-limited value of samples at fractional positions where. The
    cutoff is in cycles per input sample, 0.5 for the Nyquist rate."""
    samples = np.asarray(samples, dtype=np.float64)
    where = np.asarray(where, dtype=np.float64)
    base = np.floor(where).astype(np.int64)
    frac = where - base
    offsets = np.arange(-HALF_TAPS + 1, HALF_TAPS + 1)
    taps = base[:, None] + offsets[None, :]
    distance = frac[:, None] - offsets[None, :]
    # Kaiser window evaluated at the continuous distance from its centre
    ratio = np.clip(distance / (HALF_TAPS + 1.0), -1.0, 1.0)
    window = np.i0(KAISER_BETA * np.sqrt(1.0 - ratio ** 2)) / np.i0(KAISER_BETA)
    kernel = 2.0 * cutoff * np.sinc(2.0 * cutoff * distance) * window
    valid = (taps >= 0) & (taps < len(samples))
    values = np.where(valid, samples[np.clip(taps, 0, len(samples) - 1)], 0.0)
    return np.sum(values * kernel, axis=1)


def resample(in_times, samples, out_times, delay_samples, reference="in"):
    """Ideal output at every output event time. delay_samples is the
    converter's delay in reference samples: input samples for the direct
    form (reference="in") and output samples for the transposed form
    (reference="out")."""
    in_times = np.asarray(in_times, dtype=np.float64)
    out_times = np.asarray(out_times, dtype=np.float64)
    where = positions(in_times, out_times)
    if reference == "in":
        where = where - delay_samples
    else:
        out_period = np.gradient(out_times)
        in_period = np.interp(out_times, in_times[1:], np.diff(in_times))
        where = where - delay_samples * out_period / in_period
    in_rate = 1.0 / np.median(np.diff(in_times))
    out_rate = 1.0 / np.median(np.diff(out_times))
    cutoff = 0.5 * min(1.0, out_rate / in_rate) * 0.95
    return interpolate(samples, where, cutoff)
