#!/usr/bin/env python3
# =============================================================================
# asrc_thdn.py : THD+N of a converted tone, with a polyphase cross-check
# =============================================================================
"""THD+N over a band: a constant and the fundamental are fitted by least
squares and removed, the rest is windowed and its power integrated over
the band against the power of the fundamental."""

import numpy as np
from scipy import signal

KAISER_BETA = 20.0

# reference filter of the polyphase cross-check
PASS_EDGE = 20000.0
STOP_EDGE = 24100.0
REFERENCE_DB = 150.0


def fit(record, rate, freq):
    """Least-squares fit of a constant and a tone at freq; returns the fit
    and the residual."""
    phase = 2.0 * np.pi * freq * np.arange(len(record)) / rate
    basis = np.stack([np.ones_like(phase), np.cos(phase), np.sin(phase)], axis=1)
    weights, _, _, _ = np.linalg.lstsq(basis, record, rcond=None)
    return weights, record - basis @ weights


def thdn(samples, rate, band=(20.0, 20000.0)):
    """THD+N in dB of a record holding one tone, with the tone's frequency
    and its level in dB of full scale (full scale 1.0)."""
    record = np.asarray(samples, dtype=np.float64)
    count = len(record)

    # fundamental: coarse peak, then the frequency of least residual
    spectrum = np.abs(np.fft.rfft(record * signal.windows.hann(count)))
    peak = int(np.argmax(spectrum[1:])) + 1
    low, high = (peak - 1) * rate / count, (peak + 1) * rate / count
    for _ in range(60):
        third = (high - low) / 3.0
        left = np.sum(fit(record, rate, low + third)[1] ** 2)
        right = np.sum(fit(record, rate, high - third)[1] ** 2)
        if left < right:
            high -= third
        else:
            low += third
    freq = (low + high) / 2.0
    weights, residual = fit(record, rate, freq)
    tone_power = (weights[1] ** 2 + weights[2] ** 2) / 2.0

    # the rest, integrated over the band
    window = signal.windows.kaiser(count, KAISER_BETA)
    rest = np.abs(np.fft.rfft(residual * window)) ** 2
    freqs = np.fft.rfftfreq(count, 1.0 / rate)
    inband = (freqs >= band[0]) & (freqs <= band[1])
    rest_power = 2.0 * np.sum(rest[inband]) / (count * np.sum(window ** 2))
    return (10.0 * np.log10(rest_power / tone_power), freq,
            10.0 * np.log10(2.0 * tone_power))


def tone(count, rate, freq=1000.0, level_db=-1.0, bits=24):
    """A tone quantized to signed integers of the given width."""
    scale = (1 << (bits - 1)) - 1
    amplitude = 10.0 ** (level_db / 20.0) * scale
    phase = 2.0 * np.pi * freq * np.arange(count) / rate
    return np.round(amplitude * np.sin(phase)).astype(np.int64)


def reference_filter(up, rate):
    """Kaiser-windowed low-pass at up times the input rate, flat to 20 kHz
    and REFERENCE_DB down from 24.1 kHz, the nearest image of a 20 kHz tone
    converted from 44.1 kHz."""
    fs = up * rate
    count, beta = signal.kaiserord(REFERENCE_DB, (STOP_EDGE - PASS_EDGE) / (fs / 2.0))
    return signal.firwin(count | 1, (PASS_EDGE + STOP_EDGE) / 2.0, window=("kaiser", beta), fs=fs)


def polyphase_reference(samples, up, down, rate):
    """The same input converted by SciPy's polyphase resampler, and the
    number of output samples at each end that the filter reaches past the
    input."""
    taps = reference_filter(up, rate)
    converted = signal.resample_poly(np.asarray(samples, dtype=np.float64), up, down, window=taps)
    return converted, len(taps) // (2 * down) + 1
