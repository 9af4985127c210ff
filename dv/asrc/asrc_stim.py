#!/usr/bin/env python3
# =============================================================================
# asrc_stim.py : converter test scripts and expected results from the model
# =============================================================================
"""Builds the timed script of one converter test, runs the bit-exact model
on it and writes the files that the testbench reads with $readmemh:
script.hex, in_data.hex, exp_out.hex, exp_err.hex and exp_cnt.hex. The
records are described in the testbench."""

import argparse
import math
import os
import random
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import asrc_model as am  # noqa: E402

# =============================================================================
# Script records
# =============================================================================
OP_END = 0x00
OP_EVENT = 0x01
OP_WRITE = 0x02
OP_READ = 0x03
OP_READ_ERR = 0x04
OP_FLIP_RAM = 0x05
OP_FEED = 0x06
OP_DRAIN = 0x07
OP_ACTIVE = 0x08
OP_POLL = 0x09
OP_IRQ = 0x0C
OP_LOAD = 0x0D
OP_FLIP_FIFO = 0x0E
OP_MARK = 0x0F
OP_AFTER_RESET = 0x10
OP_FLIP_HB = 0x11
OP_TAKEN = 0x12

# real cycles between two event instants when time is compressed
EVENT_GAP = 2100
# real cycles from an event to a register access that reads its results,
# past the latency bound
SETTLE = 2600

MAX_SAMPLES = 32768

MAX_ERRORS = 256

CHANNEL_BASE = 0x100
CHANNEL_STRIDE = 0x20
CH_CTRL = 0x00
CH_STATUS = 0x04
CH_IRQ_EN = 0x08
CH_RATIO = 0x0C
CH_PHASE = 0x10
CH_GAIN = 0x14
CH_COUNT = 0x18
CH_SAMPLES = 0x1C
LOCK_CFG = 0x004
GAIN_CFG = 0x008
RAMP_CFG = 0x00C
LANE_BUSY0 = 0x020
PAR_CNT = 0x030
IRQ_SUMMARY = 0x02C

CLOCK = 360e6


def ch_reg(channel, field):
    return CHANNEL_BASE + CHANNEL_STRIDE * channel + field


def ctrl(enable=True, reset=False, in_src=0, out_src=1):
    return int(enable) | (int(reset) << 1) | (in_src << 4) | (out_src << 8)


# =============================================================================
# Stimulus words
# =============================================================================
def word_of(sample):
    word = (int(sample) & 0xFF_FFFF) << 8
    return word, am.parity(word)


def tone_words(count, rate, freq, level_db=-1.0, phase=0.0):
    amplitude = 10.0 ** (level_db / 20.0) * ((1 << 23) - 1)
    return [word_of(round(amplitude * math.sin(2.0 * math.pi * freq * n / rate + phase)))
            for n in range(count)]


def noise_words(count, rng, level=1.0):
    top = int(level * ((1 << 23) - 1))
    return [word_of(rng.randint(-top - 1, top)) for _ in range(count)]


def square_words(count, half):
    return [word_of((1 << 23) - 1 if (n // half) % 2 == 0 else -(1 << 23)) for n in range(count)]


def stamps(start, periods):
    """Timestamps from a start time and a list of periods (floats)."""
    out = []
    time = float(start)
    for period in periods:
        out.append(int(round(time)))
        time += period
    return out


# =============================================================================
# Script builder
# =============================================================================
class Stim:
    def __init__(self, name, seed=1):
        self.name = name
        self.seed = seed
        self.rng = random.Random(seed)
        self.unit = am.Unit()
        self.records = []
        self.pending = 0
        self.reads = 0
        self.notes = []
        # one line per case of a test, written to cases.txt
        self.cases = []
        # rough core cycle count of the script, for generator timing
        self.now = 0
        # CH_COUNT bits compared with the model
        self.count_mask = am.M32

    # -------------------------------------------------------------------------
    # records
    # -------------------------------------------------------------------------
    def record(self, op, a=0, b=0, c=0, delay=None):
        if delay is None:
            delay = self.pending
        self.pending = 0
        self.now += delay + (8 if op in (OP_WRITE, OP_READ, OP_READ_ERR) else 0)
        if delay >= 1 << 24:
            raise ValueError("delay too long")
        self.records.append((op << 120) | (delay << 96) | ((a & am.M32) << 64) |
                            ((b & am.M32) << 32) | (c & am.M32))

    def wait(self, cycles):
        self.pending += cycles

    # -------------------------------------------------------------------------
    # events: list of (virtual time, port, timestamp)
    # -------------------------------------------------------------------------
    def run_events(self, events, compress=True, gap=EVENT_GAP, hooks=None):
        """Sends the events in order. With compress, each new instant comes
        gap cycles after the previous one; otherwise the real spacing is the
        difference of the virtual times. hooks maps an event index to a
        function called before that event."""
        events = sorted(events, key=lambda e: (e[0], e[1]))
        index = 0
        last = None
        while index < len(events):
            if hooks and index in hooks:
                hooks[index](self)
            instant = events[index][0]
            group = {}
            while index < len(events) and events[index][0] == instant:
                group[events[index][1]] = events[index][2] & am.M32
                index += 1
            if last is None:
                self.wait(gap)
            elif compress:
                self.wait(gap)
            else:
                self.wait(int(instant - last))
            last = instant
            first = True
            for port, stamp in sorted(group.items()):
                self.record(OP_EVENT, port, stamp, delay=None if first else 0)
                first = False
            self.unit.port_events(group)

    # -------------------------------------------------------------------------
    # registers
    # -------------------------------------------------------------------------
    def write(self, offset, value, expect_err=False, strobes=0xF):
        self.record(OP_WRITE, offset, value, int(expect_err) | (strobes << 4))
        if not expect_err:
            self.unit.write(offset, value, strobes)
        self.wait(4)

    def read(self, offset, mask=am.M32):
        value = self.unit.read(offset)
        if value is None:
            mask = 0
            value = 0
        self.record(OP_READ, offset, value & mask, mask)
        self.reads += 1
        self.wait(4)

    def read_err(self, offset):
        self.record(OP_READ_ERR, offset)
        self.wait(4)

    def channel_ctrl(self, channel, value, hold_feed=True):
        """CH_CTRL write; the testbench learns the channel's activity. The
        group's feed pauses around it, because the endpoint's view of the
        channel changes a few cycles before the testbench learns it."""
        ch = self.unit.channels[channel]
        was_active = ch.active
        group = channel // 4
        resume = hold_feed and self.unit.feed_on[group]
        if resume:
            self.record(OP_FEED, group, 0)
            self.unit.feed_on[group] = False
        self.write(ch_reg(channel, CH_CTRL), value)
        if ch.active and not was_active:
            self.end_clearing(channel)
        self.record(OP_ACTIVE, channel, int(ch.active))
        if resume:
            self.record(OP_FEED, group, 1)
            self.unit.feed_on[group] = True
            self.unit.settle()

    def poll(self, offset, value, mask):
        """Reads a register until its bits under mask equal value."""
        self.record(OP_POLL, offset, value, mask)
        self.wait(4)

    def end_clearing(self, channel):
        """Waits for the register clearing of a channel, which keeps RESET
        reading 1."""
        self.poll(ch_reg(channel, CH_CTRL), 0, 0x2)

    def check_channel(self, channel):
        for field in (CH_CTRL, CH_STATUS, CH_IRQ_EN, CH_RATIO, CH_PHASE, CH_GAIN,
                      CH_COUNT, CH_SAMPLES):
            self.read(ch_reg(channel, field), self.count_mask if field == CH_COUNT else am.M32)

    def check_all(self, channels=range(16)):
        self.wait(SETTLE)
        for channel in channels:
            if self.unit.channels[channel].active:
                self.check_channel(channel)
        self.read(PAR_CNT)
        self.read(IRQ_SUMMARY)

    def irq_check(self):
        """Pulses since the last check: none when the model set no enabled
        event bit, otherwise one to as many as it set."""
        total = sum(ch.irq_sets for ch in self.unit.channels)
        done = getattr(self, "irq_done", 0)
        count = total - done
        self.irq_done = total
        self.record(OP_IRQ, min(count, 1), count)

    def mark(self, ident):
        self.record(OP_MARK, ident)

    def end(self):
        self.wait(SETTLE)
        self.unit.settle()
        self.irq_check()
        self.record(OP_END, delay=SETTLE)

    # -------------------------------------------------------------------------
    # files
    # -------------------------------------------------------------------------
    def write_files(self, folder):
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "script.hex"), "w") as handle:
            for rec in self.records:
                handle.write("%032x\n" % rec)
        with open(os.path.join(folder, "in_data.hex"), "w") as handle:
            for channel in range(16):
                words = self.unit.feed_words[channel][:MAX_SAMPLES]
                if words:
                    handle.write("@%x\n" % (channel * MAX_SAMPLES))
                    for word, par in words:
                        handle.write("%09x\n" % ((par << 32) | word))
        counts = []
        with open(os.path.join(folder, "exp_out.hex"), "w") as handle:
            for channel in range(16):
                words = self.unit.drained[channel]
                if len(words) > MAX_SAMPLES:
                    raise ValueError("channel %d: too many output samples" % channel)
                counts.append(len(words))
                if words:
                    handle.write("@%x\n" % (channel * MAX_SAMPLES))
                    for word, par in words:
                        handle.write("%09x\n" % ((par << 32) | word))
        with open(os.path.join(folder, "exp_err.hex"), "w") as handle:
            for channel in range(16):
                errors = self.unit.channels[channel].errors
                if len(errors) > MAX_ERRORS:
                    raise ValueError("channel %d: too many errors" % channel)
                counts.append(len(errors))
                if errors:
                    handle.write("@%x\n" % (channel * MAX_ERRORS))
                    for synd, addr in errors:
                        handle.write("%010x\n" % ((synd << 32) | addr))
        with open(os.path.join(folder, "exp_cnt.hex"), "w") as handle:
            for value in counts:
                handle.write("%08x\n" % value)
        with open(os.path.join(folder, "notes.txt"), "w") as handle:
            for line in self.notes:
                handle.write(line + "\n")
        if self.cases:
            with open(os.path.join(folder, "cases.txt"), "w") as handle:
                for line in self.cases:
                    handle.write(line + "\n")


# =============================================================================
# Helpers of the scenarios
# =============================================================================
def states_of(stim, channel):
    return [h[2] for h in stim.unit.channels[channel].history]


def expect(condition, text):
    """A scenario that no longer does what it is meant to is an error of
    the test, found before any simulation."""
    if not condition:
        raise AssertionError("scenario: " + text)

def port_events(port, times):
    return [(t, port, t) for t in times]


def setup_group(stim, group, in_src, out_src, feeds, irq_en=0xFF00):
    """Enables the four channels of a group with their input words. The
    feed waits until every channel is enabled, so that all four FIFOs fill
    together."""
    stim.record(OP_FEED, group, 0)
    stim.unit.feed_on[group] = False
    for i, words in enumerate(feeds):
        channel = 4 * group + i
        stim.unit.feed_words[channel] = words
        stim.write(ch_reg(channel, CH_IRQ_EN), irq_en)
        stim.channel_ctrl(channel, ctrl(True, False, in_src, out_src), hold_feed=False)
    stim.record(OP_FEED, group, 1)
    stim.unit.feed_on[group] = True
    stim.unit.settle()


def set_group(stim, group, enable, in_src, out_src):
    """Enables or disables the four channels of a group with the feed held
    until all four are written."""
    stim.record(OP_FEED, group, 0)
    stim.unit.feed_on[group] = False
    for channel in range(4 * group, 4 * group + 4):
        stim.channel_ctrl(channel, ctrl(enable, False, in_src, out_src), hold_feed=False)
    stim.record(OP_FEED, group, 1)
    stim.unit.feed_on[group] = True
    stim.unit.settle()


def mixed_feeds(stim, count, rate):
    return [tone_words(count, rate, 1000.0),
            noise_words(count, stim.rng),
            tone_words(count, rate, 7000.0, -6.0, 0.5),
            square_words(count, 37)]


# =============================================================================
# Scenarios
# =============================================================================
def scenario_ratios(stim, length):
    """Ratios 160/147, 147/160, 4 and 1/4 on the four groups."""
    stim.write(RAMP_CFG, 1024)
    p44 = CLOCK / 44100.0
    span = length * 7500.0
    t44 = stamps(1000, [p44] * int(span / p44))
    t48 = stamps(500, [7500.0] * int(span / 7500.0))
    t12 = stamps(500, [30000.0] * int(span / 30000.0))
    setup_group(stim, 0, 0, 1, mixed_feeds(stim, len(t44) + 8, 44100))
    setup_group(stim, 1, 1, 0, mixed_feeds(stim, len(t48) + 8, 48000))
    setup_group(stim, 2, 2, 1, mixed_feeds(stim, len(t12) + 8, 12000))
    setup_group(stim, 3, 1, 2, mixed_feeds(stim, len(t48) + 8, 48000))
    stim.wait(200)
    events = port_events(0, t44) + port_events(1, t48) + port_events(2, t12)
    stim.run_events(events)
    stim.check_all()
    stim.end()
    for channel, form, ratio in ((0, 0, 147 / 160), (4, 0, 160 / 147), (8, 0, 0.25), (12, 1, 0.25)):
        ch = stim.unit.channels[channel]
        expect(states_of(stim, channel) == ["ACQ", "LOCKED"] and ch.form == form,
               "channel %d did not lock once in form %d" % (channel, form))
        expect(abs(ch.s / 2 ** 32 - ratio) < 1e-5, "channel %d step off its ratio" % channel)
        expect(ch.gain == am.UNITY, "channel %d not at full gain" % channel)


def scenario_random(stim, length):
    """Ratio one on group 0, random ratios and settings on the others."""
    rng = stim.rng
    step = rng.choice([256, 512, 1024, 2048])
    lock = rng.randint(16, 64)
    stim.write(RAMP_CFG, step)
    stim.write(LOCK_CFG, (4 << 16) | (10 << 8) | lock)
    # byte strobes: only the strobed byte of a read-write register changes
    stim.write(GAIN_CFG, 0x1F1F_1F1F, strobes=0x2)
    stim.read(GAIN_CFG)
    stim.write(GAIN_CFG, 0x0000_0600, strobes=0x2)
    stim.read(GAIN_CFG)
    base = 6000.0
    periods = {0: base * rng.uniform(1.0, 1.6)}
    for port in (1, 2, 3):
        periods[port] = base * rng.uniform(1.0, 3.9)
    pairs = [(0, 0), (1, 2), (2, 3), (3, 1)]
    if rng.random() < 0.5:
        pairs[1] = (2, 1)

    # at least one group up and one down
    def upsamples(pair):
        return periods[pair[0]] > periods[pair[1]]

    if not any(upsamples(p) for p in pairs[1:]):
        pairs[3] = pairs[3][::-1]
    if all(upsamples(p) for p in pairs[1:]):
        pairs[1] = pairs[1][::-1]
    shortest = min(periods.values())
    times = {}
    for port, period in periods.items():
        jitter = [period * (1.0 + rng.uniform(-2e-6, 2e-6)) for _ in range(int(length * shortest / period))]
        times[port] = stamps(rng.randint(0, 5000), jitter)
    for group, (in_src, out_src) in enumerate(pairs):
        rate = CLOCK / periods[in_src]
        setup_group(stim, group, in_src, out_src, mixed_feeds(stim, len(times[in_src]) + 8, rate))
        stim.notes.append("group %d: ports %d to %d, ratio %.6f" %
                          (group, in_src, out_src, periods[in_src] / periods[out_src]))
    stim.notes.append("ramp step %d, lock count %d" % (step, lock))
    stim.wait(200)
    events = []
    for port, values in times.items():
        events += port_events(port, values)
    count = len(events)
    in_src, out_src = pairs[2]

    def disable(s):
        s.wait(SETTLE)
        set_group(s, 2, False, in_src, out_src)

    def enable(s):
        s.wait(SETTLE)
        set_group(s, 2, True, in_src, out_src)

    stim.run_events(events, hooks={int(count * 0.3): disable, int(count * 0.36): enable})
    stim.check_all()
    stim.end()
    expect(states_of(stim, 8).count("ACQ") == 2 and states_of(stim, 8)[-1] == "LOCKED",
           "group 2 did not start again after its disable")


def scenario_full(stim, length):
    """Sixteen channels at 96 kHz on both sides, in real time, and the lane
    load over a window once every channel is locked."""
    stim.write(RAMP_CFG, 1024)
    period_in = CLOCK / 96000.0
    period_out = period_in / (1.0 + 1e-4)
    t_in = stamps(800, [period_in] * length)
    t_out = stamps(2100, [period_out] * length)
    for group in range(4):
        setup_group(stim, group, 0, 1, mixed_feeds(stim, length + 8, 96000))
    stim.wait(200)
    events = port_events(0, t_in) + port_events(1, t_out)
    window = length // 2

    def start_load(s):
        s.record(OP_LOAD, 0)

    def stop_load(s):
        s.record(OP_LOAD, 1)

    index_start = 2 * window
    index_stop = 2 * length - 40
    stim.run_events(events, compress=False, hooks={index_start: start_load, index_stop: stop_load})
    stim.check_all()
    stim.end()


def scenario_switch(stim, length):
    """Group 0 switches its input from 44.1 to 48 kHz and back; group 1 has
    the same switch on its output side; group 2 drifts from 1.00001 to
    0.99999 while locked; group 3 drifts out of the band."""
    stim.write(RAMP_CFG, 1024)
    p44 = CLOCK / 44100.0
    p48 = 7500.0
    third = length // 3
    # port 0: 44.1 kHz, then 48 kHz slightly fast, then 44.1 kHz again
    periods0 = [p44] * third + [p48 / (1 + 2e-5)] * third + [p44] * third
    t0 = stamps(1000, periods0)
    span = t0[-1]
    t1 = stamps(500, [p48] * int(span / p48))
    # ports 2 and 3: the drift pair, 3 against 2
    t2 = stamps(300, [p48] * int(span / p48))
    count3 = int(span / p48)
    drift = []
    settle = 150
    for n in range(count3):
        if n < settle:
            ratio = 1.00001
        else:
            ratio = 1.00001 - 2e-5 * min(1.0, (n - settle) / 150.0)
        drift.append(p48 / ratio)
    t3 = stamps(4100, drift)
    # port 3 is also the output of group 3, whose input is a port that
    # leaves the band: its rate is taken from port 1 and is not needed
    setup_group(stim, 0, 0, 1, mixed_feeds(stim, len(t0) + 8, 44100))
    setup_group(stim, 1, 1, 0, mixed_feeds(stim, len(t1) + 8, 48000))
    setup_group(stim, 2, 2, 3, mixed_feeds(stim, len(t2) + 8, 48000))
    stim.wait(200)
    events = port_events(0, t0) + port_events(1, t1) + port_events(2, t2) + port_events(3, t3)
    switch_time = t0[third]
    back_time = t0[2 * third]
    ordered = sorted(events, key=lambda e: (e[0], e[1]))
    hooks = {}
    first = next(i for i, e in enumerate(ordered) if e[0] >= switch_time)
    back = next(i for i, e in enumerate(ordered) if e[0] >= back_time)
    drift_start = next(i for i, e in enumerate(ordered) if e[1] == 3 and e[0] >= t3[settle])

    def at_drift(s):
        # group 2 must be locked at full gain; clear its events
        s.wait(SETTLE)
        for channel in range(8, 12):
            s.read(ch_reg(channel, CH_STATUS))
            s.write(ch_reg(channel, CH_STATUS), 0xFF00)
        s.irq_check()
        s.mark(1)

    hooks[first] = lambda s: s.mark(2)
    hooks[back] = lambda s: s.mark(3)
    hooks[drift_start] = at_drift
    stim.run_events(ordered, hooks=hooks)
    stim.check_all()
    stim.end()
    expect(states_of(stim, 0).count("LOCKED") == 3, "group 0 did not relock twice")
    expect(states_of(stim, 4).count("LOCKED") == 3, "group 1 did not relock twice")
    for channel in range(8, 12):
        ch = stim.unit.channels[channel]
        expect(states_of(stim, channel) == ["ACQ", "LOCKED"], "drift channel left LOCKED")
        expect(ch.status & 0xFF00 == 0, "drift channel reported an event")
        expect(ch.s > 2 ** 32, "drift did not take the step through one")
        gains = [gain for _, gain, _ in ch.trace[len(ch.trace) // 2:]]
        expect(min(gains) == am.UNITY, "drift channel output not at full gain")


def scenario_band(stim, length):
    """A locked channel pair at 32 kHz whose ratio drifts from 0.9998 to
    1.012. Group 0 acquires in the transposed form, leaves its band
    above 1.005, mutes, acquires again in the direct form and ramps up.
    Group 1, the inverse pair, stays locked in the direct form, because
    its step stays inside the hysteresis of the locked threshold. The
    tracking loop is widened (KI_TRK 10) so that it follows the drift."""
    stim.write(RAMP_CFG, 1024)
    stim.write(GAIN_CFG, 0x0A05_0602)
    p32 = CLOCK / 32000.0
    t1 = stamps(500, [p32] * length)
    drift = []
    settle = length // 4
    for n in range(length):
        if n < settle:
            ratio = 1.0 - 2e-4
        else:
            ratio = 1.0 - 2e-4 + 0.0122 * min(1.0, (n - settle) / (length // 2))
        drift.append(p32 / ratio)
    t3 = stamps(4100, drift)
    end = min(t1[-1], t3[-1])
    t1 = [t for t in t1 if t <= end]
    t3 = [t for t in t3 if t <= end]
    setup_group(stim, 0, 1, 3, mixed_feeds(stim, len(t1) + 8, 32000))
    setup_group(stim, 1, 3, 1, mixed_feeds(stim, len(t3) + 8, 32000))
    stim.wait(200)
    stim.run_events(port_events(1, t1) + port_events(3, t3))
    stim.check_all()
    stim.end()
    history = stim.unit.channels[0].history
    expect(states_of(stim, 0)[:3] == ["ACQ", "LOCKED", "MUTE"], "group 0 did not mute on the band edge")
    expect(states_of(stim, 0)[-1] == "LOCKED" and stim.unit.channels[0].form == 0,
           "group 0 did not reacquire in the direct form")
    expect(stim.unit.channels[0].unlocks == 1, "group 0 unlock count")
    expect(states_of(stim, 4) == ["ACQ", "LOCKED"] and stim.unit.channels[4].form == 0,
           "group 1 left LOCKED or the direct form")
    stim.notes.append("group 0 history %s" % history)


def scenario_edge(stim, length):
    """The form threshold at a 48 kHz input (an output of 44 kHz, 8,181.8
    cycles). Group 0 acquires above it in the direct form and group 1 below
    it in the transposed form, then both drift across it while locked and
    keep their form with no event. Group 2 acquires 1.2 cycles below it."""
    stim.write(RAMP_CFG, 1024)
    stim.write(GAIN_CFG, 0x0A05_0602)
    p48 = 7500.0
    high, low = 8150.0, 8215.0
    settle = length // 4

    def drifting(start, stop):
        periods = []
        for n in range(length):
            share = min(1.0, max(0.0, (n - settle) / (length // 2)))
            periods.append(start + (stop - start) * share)
        return periods

    t1 = stamps(4100, drifting(high, low))
    t2 = stamps(2900, drifting(low, high))
    end = min(t1[-1], t2[-1])
    t0 = stamps(500, [p48] * int(end / p48))
    t3 = stamps(1700, [8183.0] * int(end / 8183.0))
    t1 = [t for t in t1 if t <= end]
    t2 = [t for t in t2 if t <= end]
    setup_group(stim, 0, 0, 1, mixed_feeds(stim, len(t0) + 8, 48000))
    setup_group(stim, 1, 0, 2, mixed_feeds(stim, len(t0) + 8, 48000))
    setup_group(stim, 2, 0, 3, mixed_feeds(stim, len(t0) + 8, 48000))
    stim.wait(200)
    ordered = sorted(port_events(0, t0) + port_events(1, t1) + port_events(2, t2) + port_events(3, t3),
                     key=lambda e: (e[0], e[1]))
    drift_start = next(i for i, e in enumerate(ordered) if e[1] == 1 and e[0] >= t1[settle])

    def at_drift(s):
        # both drift groups locked at full gain; their events cleared
        s.wait(SETTLE)
        for channel in range(0, 8):
            s.read(ch_reg(channel, CH_STATUS))
            s.write(ch_reg(channel, CH_STATUS), 0xFF00)
        s.irq_check()

    stim.run_events(ordered, hooks={drift_start: at_drift})
    stim.check_all()
    stim.end()
    for channel, form in ((0, 0), (4, 1), (8, 1)):
        ch = stim.unit.channels[channel]
        expect(states_of(stim, channel) == ["ACQ", "LOCKED"] and ch.form == form,
               "channel %d did not lock once in form %d" % (channel, form))
    for channel in (0, 4):
        ch = stim.unit.channels[channel]
        expect(ch.status & 0xFF00 == 0, "drift channel %d reported an event" % channel)
    expect(stim.unit.channels[0].s > (low / p48 - 0.001) * 2 ** 32, "group 0 did not drift across")
    expect(stim.unit.channels[4].s > (p48 / high - 0.001) * 2 ** 32, "group 1 did not drift across")


def dc_words(count, value):
    return [word_of(value)] * count


def scenario_lock(stim, length):
    """LOCK_COUNT of zero: the channel locks after 256 consecutive driving
    events inside the window, read in the cycles around the lock."""
    stim.write(RAMP_CFG, 1024)
    stim.write(LOCK_CFG, (4 << 16) | (4 << 8) | 0)
    stim.read(LOCK_CFG)
    p44 = CLOCK / 44100.0
    p48 = 7500.0 * (1.0 + 3e-6)
    t0 = stamps(1000, [p44] * length)
    t1 = stamps(333, [p48] * int(t0[-1] / p48))
    events = sorted(port_events(0, t0) + port_events(1, t1), key=lambda e: (e[0], e[1]))

    # the event that locks channel 0, from a run of the model alone
    probe = am.Unit()
    probe.write(LOCK_CFG, (4 << 16) | (4 << 8) | 0)
    probe.channels[0].write_ctrl(ctrl(True, False, 0, 1))
    lock_at = None
    for index, (_, port, stamp) in enumerate(events):
        probe.port_events({port: stamp})
        if probe.channels[0].state == am.LOCKED:
            lock_at = index
            break
    expect(lock_at is not None, "channel 0 never locks")

    def status(s):
        s.wait(SETTLE)
        s.read(ch_reg(0, CH_STATUS))
        s.read(ch_reg(0, CH_PHASE))

    setup_group(stim, 0, 0, 1, mixed_feeds(stim, len(t0) + 8, 44100))
    stim.wait(200)
    stim.run_events(events, hooks={lock_at: status, lock_at + 1: status})
    stim.check_all()
    stim.end()
    ch = stim.unit.channels[0]
    expect(states_of(stim, 0) == ["ACQ", "LOCKED"], "channel 0 did not lock once")
    expect(ch.history[1][0] - ch.history[0][0] >= 256, "channel 0 locked before 256 driving events")


def send_burst(stim, regular, drops):
    """A regular input and output event in one cycle, and one more of each
    in the next cycle, which find the queues full."""
    (_, in_port, in_stamp), (_, out_port, out_stamp) = regular
    stim.wait(EVENT_GAP)
    stim.record(OP_EVENT, in_port, in_stamp)
    stim.record(OP_EVENT, out_port, out_stamp, delay=0)
    stim.unit.port_events({in_port: in_stamp, out_port: out_stamp})
    extra = (out_stamp + 1) & am.M32
    stim.record(OP_EVENT, in_port, extra, delay=1)
    stim.record(OP_EVENT, out_port, extra, delay=0)
    stim.unit.port_events({in_port: extra, out_port: extra}, drops)


def scenario_overflow(stim, length, accepted=()):
    """EVT_OVF: a burst of events closer than the processor takes them,
    first on channel 0 alone, then on all 16 channels. A channel whose
    first event of the burst was already taken keeps the second input, so
    the channels in accepted drop only the second output; the inputs are
    constant so that both outcomes give the same samples."""
    # a burst drops one or two events of a channel: CH_COUNT is cleared
    # before it, and its slips are compared in bits 31:18 only
    stim.count_mask = 0xFFFC_FFFF
    stim.write(RAMP_CFG, 4096)
    p44 = CLOCK / 44100.0
    p48 = 7500.0 * (1.0 + 3e-6)
    t0 = stamps(1000, [p44] * length)
    t1 = stamps(333, [p48] * int(t0[-1] / p48))
    events = sorted(port_events(0, t0) + port_events(1, t1), key=lambda e: (e[0], e[1]))
    for channel in range(16):
        stim.unit.feed_words[channel] = dc_words(len(t0) + 8, (channel + 1) * 0x7_1234 - 0x40_0000)
    stim.write(ch_reg(0, CH_IRQ_EN), 0xFF00)
    stim.channel_ctrl(0, ctrl(True, False, 0, 1))
    stim.wait(200)

    def drops_for(channels):
        return {c: ("out",) if c in accepted else ("in", "out") for c in channels}

    def burst_at(index):
        # an input followed directly by an output, both regular
        while not (events[index][1] == 0 and events[index + 1][1] == 1):
            index += 1
        return index

    first = burst_at(length // 4)
    stim.run_events(events[:first])
    stim.wait(SETTLE)
    stim.write(ch_reg(0, CH_COUNT), 0)
    send_burst(stim, events[first:first + 2], drops_for([0]))
    stim.check_all()
    stim.irq_check()

    enable = burst_at(first + length // 5)
    stim.run_events(events[first + 2:enable])
    # the last sample of channel 0 leaves before its group gets members
    stim.wait(SETTLE)
    for group in range(4):
        stim.record(OP_FEED, group, 0)
        stim.unit.feed_on[group] = False
    for channel in range(1, 16):
        stim.write(ch_reg(channel, CH_IRQ_EN), 0xFF00)
        stim.channel_ctrl(channel, ctrl(True, False, 0, 1), hold_feed=False)
    for group in range(4):
        stim.record(OP_FEED, group, 1)
        stim.unit.feed_on[group] = True
    stim.unit.settle()

    second = burst_at(enable + length // 4)
    stim.run_events(events[enable:second])
    stim.check_all()
    stim.irq_check()
    for channel in range(16):
        stim.write(ch_reg(channel, CH_COUNT), 0)
    send_burst(stim, events[second:second + 2], drops_for(range(16)))
    stim.check_all()
    stim.irq_check()
    stim.run_events(events[second + 2:])
    stim.check_all()
    stim.end()
    for channel in range(16):
        ch = stim.unit.channels[channel]
        expect(ch.status & am.EVT_OVF_BIT, "channel %d did not drop" % channel)
        expect(states_of(stim, channel)[-1] == "LOCKED", "channel %d did not lock again" % channel)
        expect("WAIT" in states_of(stim, channel), "channel %d did not enter WAIT" % channel)


def scenario_faults(stim, length):
    """Parity errors in every buffer, underrun and overflow, input events
    that stop and come back, and a channel reset in mid-stream."""
    # offsets that hold no register answer with an error; a write to a
    # read-only register is ignored
    for offset in (0x034, 0x0FC, 0x400):
        stim.read_err(offset)
    stim.write(0x0F0, 1, expect_err=True)
    stim.write(ch_reg(3, CH_RATIO), 0x1234_5678)
    stim.read(ch_reg(3, CH_RATIO))
    stim.write(RAMP_CFG, 1024)
    p32 = CLOCK / 32000.0
    p48 = 7500.0
    t0 = stamps(1000, [p32] * length)
    span = t0[-1]
    t1 = stamps(500, [p48] * int(span / p48))
    count2 = int(span / p48)
    stop = count2 // 2
    t2 = stamps(700, [p48 * (1 + 1e-5)] * count2)
    # port 2 stops for a while and comes back
    t2 = t2[:stop] + t2[stop + 40:]
    t3 = stamps(3000, [p48] * int(span / p48))
    feeds0 = mixed_feeds(stim, len(t0) + 64, 32000)
    # one input sample of channel 1 arrives with bad parity
    bad = len(t0) // 3
    word, par = feeds0[1][bad]
    feeds0[1][bad] = (word, par ^ 1)
    setup_group(stim, 0, 0, 1, feeds0)
    setup_group(stim, 1, 1, 0, mixed_feeds(stim, len(t1) + 8, 48000))
    stim.unit.feed_words[8] = tone_words(len(t0) + 64, 32000, 1000.0)
    stim.write(ch_reg(8, CH_IRQ_EN), 0xFF00)
    stim.channel_ctrl(8, ctrl(True, False, 0, 1))
    setup_group(stim, 3, 2, 3, mixed_feeds(stim, len(t2) + 8, 48000))
    stim.wait(200)
    events = port_events(0, t0) + port_events(1, t1) + port_events(2, t2) + port_events(3, t3)
    ordered = sorted(events, key=lambda e: (e[0], e[1]))
    n = len(ordered)
    hooks = {}

    def flip_direct(s):
        # an entry of channel 0 that the next output reads
        ch = s.unit.channels[0]
        entry = ((((2 * ch.pos) & am.M48) >> 32) + 1) % am.DEPTH
        s.wait(SETTLE)
        s.record(OP_FLIP_RAM, 0 * am.DEPTH + entry, 40)
        s.unit.flip_buffer(0, entry)

    def flip_transposed(s):
        # a partial sum of channel 4 that is still to be emitted
        ch = s.unit.channels[4]
        entry = (ch.last_emit + 3) % am.DEPTH
        s.wait(SETTLE)
        s.record(OP_FLIP_RAM, 4 * am.DEPTH + entry, 3)
        s.unit.flip_buffer(4, entry)

    def stall(s):
        s.wait(SETTLE)
        s.record(OP_DRAIN, 0, 0)
        s.unit.drain_on[0] = False

    def release_with_flip(s):
        s.wait(SETTLE)
        ch = s.unit.channels[2]
        slot = ch.out_fifo.rd
        s.record(OP_FLIP_FIFO, 2, slot)
        s.unit.flip_out_fifo(2, slot)
        s.record(OP_DRAIN, 0, 1)
        s.unit.drain_on[0] = True
        s.unit.settle()

    def starve(s):
        s.wait(SETTLE)
        s.record(OP_FEED, 3, 0)
        s.unit.feed_on[3] = False

    def resume(s):
        s.wait(SETTLE)
        s.record(OP_FEED, 3, 1)
        s.unit.feed_on[3] = True
        s.unit.settle()

    def reset_on(s):
        s.wait(SETTLE)
        s.record(OP_FEED, 2, 0)
        s.unit.feed_on[2] = False
        s.channel_ctrl(8, ctrl(True, True, 0, 1))
        s.read_err(ch_reg(8, CH_STATUS))
        s.write(ch_reg(8, CH_IRQ_EN), 0, expect_err=True)
        s.read(ch_reg(8, CH_CTRL))
        # a channel in reset leaves the others served
        s.read(ch_reg(4, CH_GAIN))

    def reset_off(s):
        s.wait(SETTLE)
        s.write(ch_reg(8, CH_CTRL), ctrl(True, False, 0, 1))
        # the testbench polls CH_CTRL and reads CH_STATUS in the cycle after
        # RESET reads 0; errors are expected only before
        s.record(OP_AFTER_RESET, 8, ch_reg(8, CH_STATUS), s.unit.read(ch_reg(8, CH_STATUS)))
        s.record(OP_ACTIVE, 8, 1)
        s.record(OP_FEED, 2, 1)
        s.unit.feed_on[2] = True
        s.unit.settle()

    hooks[int(n * 0.30)] = flip_direct
    hooks[int(n * 0.32)] = flip_transposed
    hooks[int(n * 0.40)] = stall
    hooks[int(n * 0.44)] = release_with_flip
    hooks[int(n * 0.50)] = starve
    hooks[int(n * 0.53)] = resume
    hooks[int(n * 0.60)] = reset_on
    hooks[int(n * 0.63)] = reset_off
    stim.run_events(ordered, hooks=hooks)
    stim.check_all()
    # clearing registers: W1C status bits, WC counters
    stim.write(ch_reg(0, CH_STATUS), 0x0400)
    stim.read(ch_reg(0, CH_STATUS))
    stim.write(ch_reg(0, CH_COUNT), 0)
    stim.read(ch_reg(0, CH_COUNT))
    stim.write(ch_reg(1, CH_SAMPLES), 0)
    stim.read(ch_reg(1, CH_SAMPLES))
    stim.write(PAR_CNT, 0)
    stim.read(PAR_CNT)
    stim.read(IRQ_SUMMARY)
    stim.end()
    unit = stim.unit
    expect([e[0] for e in unit.channels[0].errors] == [am.SYND_BUFFER] * len(unit.channels[0].errors)
           and unit.channels[0].errors, "no sample buffer error in the direct form")
    expect([e[0] for e in unit.channels[1].errors] == [am.SYND_IN_FIFO], "input FIFO error")
    expect([e[0] for e in unit.channels[2].errors] == [am.SYND_OUT_FIFO], "output FIFO error")
    expect([e[0] for e in unit.channels[4].errors] == [am.SYND_BUFFER], "partial sum error")
    expect(all(unit.channels[c].status & am.OUT_OVF_BIT for c in range(4)), "no overflow")
    expect(all(unit.channels[c].status & am.IN_UNF_BIT for c in range(12, 16)), "no underrun")
    expect("HOLD" in states_of(stim, 12) and states_of(stim, 12)[-1] == "LOCKED",
           "group 3 did not hold and relock")
    expect(states_of(stim, 8)[-1] == "LOCKED" and len(states_of(stim, 8)) == 4,
           "channel 8 did not relock after its reset")


def scenario_generators(stim, length):
    """Channels driven by the four rate generators, 44.1 to 48 kHz on group
    0 and 96 kHz to 96 kHz with an offset on group 1. Both generators of a
    channel start with one ASRC_CTRL write, so every timestamp difference,
    and with it every sample, is the same whatever cycle the write takes
    effect in. The generators stop in the middle of a gap between events."""
    stim.write(RAMP_CFG, 1024)
    periods = [round(CLOCK / 44100.0 * 256), 7500 * 256, 3750 * 256, round(3750 * 256 / 1.0001)]
    for g, period in enumerate(periods):
        stim.write(0x010 + 4 * g, period)
        stim.read(0x010 + 4 * g)
    setup_group(stim, 0, 4, 5, mixed_feeds(stim, length + 8, 44100))
    setup_group(stim, 1, 6, 7, mixed_feeds(stim, 3 * length + 8, 96000))
    stim.wait(200)
    stim.write(0x000, 0xF)
    start = stim.now
    stim.unit.start_generators(start)
    stop = start + int(length * 7500)
    events = sorted(stim.unit.generator_events(stop + 4000))
    # stop in the middle of the widest gap near the end
    times = [t for t, _ in events]
    best = max(range(len(times) - 40, len(times) - 1), key=lambda i: times[i + 1] - times[i])
    stop = (times[best] + times[best + 1]) // 2
    margin = min(stop - times[best], times[best + 1] - stop)
    expect(margin > 600, "generators stop too close to an event")
    stim.wait(stop - stim.now)
    stim.record(OP_WRITE, 0x000, 0, 0)
    stim.unit.write(0x000, 0)
    for count, source in events[:best + 1]:
        stim.unit.port_events({source: count})
    stim.read(0x000)
    stim.check_all()
    stim.end()
    for channel in (0, 4):
        expect(states_of(stim, channel) == ["ACQ", "LOCKED"], "generator channel did not lock")


# THD+N runs: channel, output rate and tone frequency, Hz; a tone level
# other than -1 dBFS is given as a fourth value
THDN_UP = ((0, 1000.0), (1, 19000.0), (2, 10000.0), (3, 20000.0),
           (8, 5000.0), (9, 15000.0), (10, 1000.0, -20.0), (11, 19000.0, -6.0))
THDN_DOWN = ((4, 1000.0), (5, 19000.0), (6, 10000.0), (7, 20000.0),
             (12, 5000.0), (13, 15000.0), (14, 1000.0, -20.0), (15, 19000.0, -6.0))
NEAR_TONES = ((0, 1000.0), (1, 5000.0), (2, 10000.0), (3, 15000.0),
              (4, 19000.0), (5, 20000.0), (6, 1000.0, -20.0), (7, 10000.0, -6.0))
# 96, 192 to 48 kHz and 48 to 96, 192 kHz, one group each
HIGH_GROUPS = ((2, 1, 96000.0, 48000.0), (3, 1, 192000.0, 48000.0),
               (1, 2, 48000.0, 96000.0), (1, 3, 48000.0, 192000.0))


def tone_feeds(table, count, rate):
    return [tone_words(count, rate, entry[1], entry[2] if len(entry) > 2 else -1.0)
            for entry in table]


def scenario_thdn(stim, length):
    """Measurement: tones at -1 dBFS converted from 44.1 to 48 kHz on
    groups 0 and 2 and from 48 to 44.1 kHz on groups 1 and 3, on
    asynchronous event clocks."""
    p44 = CLOCK / 44100.0
    p48 = 7500.0 * (1.0 + 3e-6)
    count_in = length
    t0 = stamps(1000, [p44] * count_in)
    span = t0[-1]
    t1 = stamps(333, [p48] * int(span / p48))
    # the event instants before they are rounded to whole cycles
    stim.exact_times = (1000 + p44 * np.arange(len(t0)), 333 + p48 * np.arange(len(t1)))
    up = tone_feeds(THDN_UP, len(t0) + 8, 44100)
    down = tone_feeds(THDN_DOWN, len(t1) + 8, 48000)
    setup_group(stim, 0, 0, 1, up[:4])
    setup_group(stim, 1, 1, 0, down[:4])
    setup_group(stim, 2, 0, 1, up[4:])
    setup_group(stim, 3, 1, 0, down[4:])
    stim.wait(200)
    stim.run_events(port_events(0, t0) + port_events(1, t1))
    stim.check_all([0, 4, 8, 12])
    stim.end()
    for channel in (0, 4, 8, 12):
        expect(states_of(stim, channel) == ["ACQ", "LOCKED"], "channel %d did not lock once" % channel)
        expect(stim.unit.channels[channel].form == 0, "channel %d not in the direct form" % channel)


def scenario_thdn_near(stim, length):
    """Measurement: tones converted from 48 kHz to an output 100 ppm fast,
    on groups 0 and 1."""
    p48 = 7500.0
    fast = 7500.0 / (1.0 + 1e-4)
    t1 = stamps(333, [fast] * length)
    t0 = stamps(1000, [p48] * int(t1[-1] / p48))
    feeds = tone_feeds(NEAR_TONES, len(t0) + 8, 48000)
    setup_group(stim, 0, 0, 1, feeds[:4])
    setup_group(stim, 1, 0, 1, feeds[4:])
    stim.wait(200)
    stim.run_events(port_events(0, t0) + port_events(1, t1))
    stim.check_all([0, 4])
    stim.end()
    for channel in (0, 4):
        expect(states_of(stim, channel) == ["ACQ", "LOCKED"], "channel %d did not lock once" % channel)
        expect(stim.unit.channels[channel].form == 0, "channel %d not in the direct form" % channel)


def scenario_thdn_high(stim, length):
    """Measurement: 1 kHz at -1 dBFS converted from 96 and from 192 kHz to
    48 kHz and from 48 kHz to 96 and to 192 kHz, one group each, in real
    time. The 48 kHz clock runs 100 ppm fast, which keeps the steps at a
    ratio of four inside the rated range."""
    periods = {1: 7500.0 / (1.0 + 1e-4), 2: CLOCK / 96000.0, 3: CLOCK / 192000.0}
    t1 = stamps(333, [periods[1]] * length)
    span = t1[-1]
    times = {1: t1, 2: stamps(1000, [periods[2]] * int(span / periods[2])),
             3: stamps(1500, [periods[3]] * int(span / periods[3]))}
    for group, (in_src, out_src, in_rate, _out_rate) in enumerate(HIGH_GROUPS):
        count = len(times[in_src]) + 8
        setup_group(stim, group, in_src, out_src,
                    [tone_words(count, in_rate, 1000.0, -1.0, 0.3 * i) for i in range(4)])
    stim.wait(200)
    stim.run_events(port_events(1, times[1]) + port_events(2, times[2]) + port_events(3, times[3]),
                    compress=False)
    stim.check_all([0, 4, 8, 12])
    stim.end()
    for channel, form in ((0, 1), (4, 1), (8, 0), (12, 0)):
        expect(states_of(stim, channel) == ["ACQ", "LOCKED"], "channel %d did not lock once" % channel)
        expect(stim.unit.channels[channel].form == form, "channel %d not in form %d" % (channel, form))


def scenario_relock(stim, length):
    """Measurement: channel 0 locked at 44.1 to 48 kHz, its input switches
    to 48 kHz; the testbench logs the output events at the switch and at
    each interrupt."""
    p44 = CLOCK / 44100.0
    p48 = 7500.0
    half = length // 2
    t0 = stamps(1000, [p44] * half + [p48 / (1 + 2e-5)] * half)
    span = t0[-1]
    t1 = stamps(333, [p48] * int(span / p48))
    stim.unit.feed_words[0] = tone_words(len(t0) + 8, 44100, 1000.0, -1.0)
    stim.write(ch_reg(0, CH_IRQ_EN), 0x0100)
    stim.channel_ctrl(0, ctrl(True, False, 0, 1))
    stim.wait(200)
    ordered = sorted(port_events(0, t0) + port_events(1, t1), key=lambda e: (e[0], e[1]))
    first = next(i for i, e in enumerate(ordered) if e[1] == 0 and e[0] >= t0[half])
    stim.run_events(ordered, hooks={first: lambda s: s.mark(2)})
    stim.check_all([0])
    stim.end()


def lock_index(events, setup, channel):
    """Index of the event that locks a channel, from a run of the model on
    the events alone; the loop does not depend on the samples."""
    probe = am.Unit()
    setup(probe)
    for index, (_, port, stamp) in enumerate(events):
        probe.port_events({port: stamp})
        if probe.channels[channel].state == am.LOCKED:
            return index
    return None


def scenario_burst(stim, length):
    """Sixteen channels at 96 kHz on both sides with the input and output
    events of every channel in one cycle, in real time. All sixteen acquire
    and lock together; mark 1 follows their lock."""
    stim.write(RAMP_CFG, 1024)
    period = CLOCK / 96000.0
    times = stamps(800, [period] * length)
    events = sorted(port_events(0, times) + port_events(1, times), key=lambda e: (e[0], e[1]))

    def setup(unit):
        unit.write(RAMP_CFG, 1024)
        for channel in range(16):
            unit.channels[channel].write_ctrl(ctrl(True, False, 0, 1))

    locked = lock_index(events, setup, 0)
    expect(locked is not None and locked + 40 < len(events), "the channels do not lock")
    for group in range(4):
        setup_group(stim, group, 0, 1, mixed_feeds(stim, length + 8, 96000))
    stim.wait(200)
    # hooks run at the first event of an instant
    after = next(i for i in range(locked + 2, len(events)) if events[i][0] != events[i - 1][0])
    stim.run_events(events, compress=False, hooks={after: lambda s: s.mark(1)})
    stim.check_all()
    stim.end()
    for channel in range(16):
        expect(states_of(stim, channel) == ["ACQ", "LOCKED"], "channel %d did not lock once" % channel)
        expect(stim.unit.channels[channel].history == stim.unit.channels[0].history,
               "channel %d did not lock with channel 0" % channel)


def scenario_history(stim, length):
    """Full histories in both forms: 44.1 to 48 kHz and 48 to 192 kHz in the
    direct form, 192 and 96 to 48 kHz in the transposed form, with noise,
    tones and a full-scale square wave, in real time. Every storage entry
    of every channel is written many times over."""
    stim.write(RAMP_CFG, 1024)
    periods = {0: CLOCK / 44100.0, 1: 7500.0 / (1.0 + 1e-4), 2: CLOCK / 96000.0, 3: CLOCK / 192000.0}
    t1 = stamps(333, [periods[1]] * length)
    span = t1[-1]
    times = {1: t1}
    for port, start in ((0, 1000), (2, 1700), (3, 2400)):
        times[port] = stamps(start, [periods[port]] * int(span / periods[port]))
    pairs = ((0, 1, 44100), (1, 3, 48000), (3, 1, 192000), (2, 1, 96000))
    for group, (in_src, out_src, rate) in enumerate(pairs):
        feeds = mixed_feeds(stim, len(times[in_src]) + 8, rate)
        feeds[1] = noise_words(len(times[in_src]) + 8, stim.rng)
        setup_group(stim, group, in_src, out_src, feeds)
    stim.wait(200)
    events = []
    for port, values in times.items():
        events += port_events(port, values)
    stim.run_events(events, compress=False)
    stim.check_all()
    stim.end()
    for group, form in enumerate((0, 0, 1, 1)):
        ch = stim.unit.channels[4 * group]
        expect(states_of(stim, 4 * group) == ["ACQ", "LOCKED"] and ch.form == form,
               "group %d did not lock once in form %d" % (group, form))
        expect(min(ch.events_in, ch.events_out) > 4 * am.HB_TAPS + 4 * am.DEPTH,
               "group %d does not fill its history several times" % group)


def onset_residual(raw, start, count, rate):
    """Largest residual, relative to the amplitude, of a tone fitted to the
    samples start to start + count - 1, the frequency searched near 1 kHz."""
    import asrc_thdn as th
    record = np.asarray(raw[start:start + count], dtype=np.float64)
    low, high = 800.0, 1200.0
    for _ in range(50):
        third = (high - low) / 3.0
        if np.sum(th.fit(record, rate, low + third)[1] ** 2) < np.sum(th.fit(record, rate, high - third)[1] ** 2):
            high -= third
        else:
            low += third
    weights, residual = th.fit(record, rate, (low + high) / 2.0)
    return np.max(np.abs(residual)) / max(1.0, np.hypot(weights[1], weights[2]))


def scenario_onset(stim, length):
    """Lock and relock at ratios near four and two: groups 0 and 1 convert
    port 0 to 192 kHz on port 3 and to 96 kHz on port 2. Port 0 runs at
    50 kHz and switches to 48 kHz halfway, so both groups mute, acquire and
    lock again. From each lock on, the samples before the gain have no
    start-up left in them."""
    periods = [CLOCK / 50000.0] * (length // 2) + [7500.0 / (1.0 + 1e-4)] * (length - length // 2)
    t0 = stamps(1000, periods)
    span = t0[-1]
    t2 = stamps(1700, [CLOCK / 96000.0] * int(span / (CLOCK / 96000.0)))
    t3 = stamps(2400, [CLOCK / 192000.0] * int(span / (CLOCK / 192000.0)))
    count = len(t0) + 8
    setup_group(stim, 0, 0, 3, [tone_words(count, 50000, 1000.0, -1.0, 0.4 * i) for i in range(4)])
    setup_group(stim, 1, 0, 2, [tone_words(count, 50000, 1000.0, -1.0, 0.4 * i) for i in range(4)])
    stim.wait(200)
    stim.run_events(port_events(0, t0) + port_events(2, t2) + port_events(3, t3), compress=False)
    stim.check_all([0, 4])
    stim.end()
    ramp = -(-am.UNITY // stim.unit.cfg.step)
    for channel, rate in ((0, 192000.0), (1, 192000.0), (4, 96000.0), (5, 96000.0)):
        ch = stim.unit.channels[channel]
        expect(states_of(stim, channel) == ["ACQ", "LOCKED", "MUTE", "WAIT", "ACQ", "LOCKED"],
               "channel %d did not lock, mute and lock again" % channel)
        states = [state for state, _, _ in ch.trace]
        starts = [i for i in range(1, len(states)) if states[i] == "LOCKED" and states[i - 1] != "LOCKED"]
        for start in starts:
            residual = onset_residual(ch.raw, start, ramp + 384, rate)
            stim.notes.append("channel %d: lock at output %d, residual %.2e of the tone" % (channel, start, residual))
            expect(residual < 1e-4, "channel %d: start-up in the output from the lock at %d" % (channel, start))


def first_state(stim, channel, state, after=0):
    """Output events of a channel at its first entry into a state after
    the given count, or None."""
    for outs, _ins, name in stim.unit.channels[channel].history:
        if name == state and outs > after:
            return outs
    return None


def scenario_loss(stim, length):
    """Channels that lose their input events or unlock in each form, all
    converted to 48 kHz on port 1. Group 0 runs from 96 kHz on port 0 in
    the transposed form until port 0 steps to 52 kHz, unlocks, and
    reacquires in the direct form. Group 1 locks from 96 kHz on port 2 in
    the transposed form, and port 2 stops for a while, so the group holds
    and acquires again. Group 3 is enabled just before port 2 stops and
    loses its input in ACQ. Group 2 locks from 44.1 kHz on port 3, port 3
    steps to 47 kHz, and its events stop during the mute ramp."""
    stim.write(RAMP_CFG, 1024)
    p48 = 7500.0
    p96 = CLOCK / 96000.0
    p44 = CLOCK / 44100.0
    p47 = CLOCK / 47000.0
    p52 = CLOCK / 52000.0
    t1 = stamps(500, [p48] * length)
    end = t1[-1]

    def at_output(n):
        return t1[0] + n * p48

    def span(start, stop, period, phase=0.0):
        times = []
        time = start + phase
        while time < stop:
            times.append(int(round(time)))
            time += period
        return times

    step0 = length * 2 // 7
    t0 = span(1000, at_output(step0), p96)
    t0 += span(t0[-1] + p52, end, p52)
    stop2, resume2 = length * 2 // 7, length // 2
    t2 = span(2900, at_output(stop2), p96) + span(at_output(resume2), end, p96, 700)
    step3 = length * 5 // 14
    t3_locked = span(4100, at_output(step3), p44)
    t3_step = span(t3_locked[-1] + p47, end, p47)

    # the instant group 2 mutes after its step, from the model alone
    probe = am.Unit()
    probe.write(RAMP_CFG, 1024)
    probe.channels[8].write_ctrl(ctrl(True, False, 3, 1))
    mute_at = None
    for time, port, stamp in sorted(port_events(1, t1) + port_events(3, t3_locked + t3_step),
                                    key=lambda e: (e[0], e[1])):
        probe.port_events({port: stamp})
        if probe.channels[8].state == am.MUTE:
            mute_at = time
            break
    expect(mute_at is not None, "group 2 does not mute after its step")
    resume3 = length * 9 // 14
    t3 = t3_locked + [t for t in t3_step if t <= mute_at + 2 * p48]
    t3 += span(at_output(resume3), end, p44, 300)

    setup_group(stim, 0, 0, 1, mixed_feeds(stim, len(t0) + 8, 96000))
    setup_group(stim, 1, 2, 1, mixed_feeds(stim, len(t2) + 8, 96000))
    setup_group(stim, 2, 3, 1, mixed_feeds(stim, len(t3) + 8, 44100))
    stim.wait(200)
    ordered = sorted(port_events(0, t0) + port_events(1, t1) + port_events(2, t2) + port_events(3, t3),
                     key=lambda e: (e[0], e[1]))
    late = next(i for i, e in enumerate(ordered) if e[0] >= at_output(stop2 - 6))

    def enable_late(s):
        s.wait(SETTLE)
        setup_group(s, 3, 2, 1, mixed_feeds(s, len(t2) + 8, 96000))

    stim.run_events(ordered, hooks={late: enable_late})
    stim.check_all()
    stim.end()

    # group 0: unlocks in the transposed form, reacquires in the direct form
    ch = stim.unit.channels[0]
    expect(states_of(stim, 0) == ["ACQ", "LOCKED", "MUTE", "WAIT", "ACQ", "LOCKED"] and ch.form == 0,
           "group 0 did not move from the transposed to the direct form")
    expect(first_state(stim, 0, "MUTE") > step0, "group 0 muted before its step")
    # group 1: holds in the transposed form and locks again in it
    expect(states_of(stim, 4) == ["ACQ", "LOCKED", "HOLD", "WAIT", "ACQ", "LOCKED"]
           and stim.unit.channels[4].form == 1, "group 1 did not hold and relock transposed")
    # group 3: loses its input in ACQ, which enters WAIT at once
    history = stim.unit.channels[12].history
    expect([h[2] for h in history] == ["ACQ", "WAIT", "ACQ", "LOCKED"]
           and stim.unit.channels[12].form == 1, "group 3 did not lose its input in ACQ")
    # group 2: mutes in the direct form and holds during the ramp
    states = states_of(stim, 8)
    expect(states[:5] == ["ACQ", "LOCKED", "MUTE", "HOLD", "WAIT"] and states[-1] == "LOCKED",
           "group 2 did not hold during its mute ramp")
    for channel in (4, 8, 12):
        expect(stim.unit.channels[channel].status & am.LOSS_BIT, "channel %d set no LOSS" % channel)
    stim.notes.append("histories: " + "; ".join("%d %s" % (c, stim.unit.channels[c].history)
                                                  for c in (0, 4, 8, 12)))


def scenario_fsync(stim, length):
    """The locked threshold of the direct form. Group 0 converts 88.2 kHz
    on port 0 to 48 kHz on port 1, and port 0 loses one FSYNC while the
    group measures its periods, so it acquires in the direct form. Its
    step settles past the locked threshold, so it must return to WAIT at
    the lock decision and lock in the transposed form. Port 2 runs at
    44.1 kHz and later drifts to 43.3 kHz. Group 2 converts 48 kHz on port
    1 to port 2, locks in the direct form and mutes once the output falls
    below the locked threshold (about 43.66 kHz), then locks in the
    transposed form. Group 1 converts 48 kHz on port 3 to port 2, and port
    3 sends one extra event while the group measures its periods, so it
    acquires in the transposed form, which it keeps through the drift."""
    stim.write(RAMP_CFG, 1024)
    stim.write(GAIN_CFG, 0x0A05_0602)
    p48 = 7500.0
    p88 = CLOCK / 88200.0
    t1 = stamps(500, [p48] * length)
    end = t1[-1]
    t0_all = stamps(1000, [p88] * int(end / p88))
    t3 = stamps(1700, [p48] * int(end / p48))
    settle = length // 4
    high, low = CLOCK / 44100.0, CLOCK / 43300.0
    drift = [high + (low - high) * min(1.0, max(0.0, (n - settle) / (length // 2)))
             for n in range(int(length * p48 / high))]
    t2 = [t for t in stamps(2900, drift) if t <= end]

    # the lost FSYNC: the first input event whose loss makes group 0
    # choose the direct form, from the model alone
    lost = None
    for index in range(1, 8):
        probe = am.Unit()
        probe.channels[0].write_ctrl(ctrl(True, False, 0, 1))
        times = t0_all[:index] + t0_all[index + 1:]
        for _, port, stamp in sorted(port_events(0, times[:12]) + port_events(1, t1[:8]),
                                     key=lambda e: (e[0], e[1])):
            probe.port_events({port: stamp})
            if probe.channels[0].state != am.WAIT:
                break
        if probe.channels[0].state == am.ACQ and probe.channels[0].form == 0:
            lost = index
            break
    expect(lost is not None, "no lost FSYNC makes group 0 choose the direct form")
    t0 = t0_all[:lost] + t0_all[lost + 1:]
    stim.notes.append("port 0 loses its event %d" % lost)

    # the extra event of port 3, halfway between two events, that makes
    # group 1 choose the transposed form
    extra = None
    for index in range(8):
        probe = am.Unit()
        probe.channels[4].write_ctrl(ctrl(True, False, 3, 2))
        times = sorted(t3[:12] + [(t3[index] + t3[index + 1]) // 2])
        for _, port, stamp in sorted(port_events(3, times) + port_events(2, t2[:8]),
                                     key=lambda e: (e[0], e[1])):
            probe.port_events({port: stamp})
            if probe.channels[4].state != am.WAIT:
                break
        if probe.channels[4].state == am.ACQ and probe.channels[4].form == 1:
            extra = index
            break
    expect(extra is not None, "no extra event makes group 1 choose the transposed form")
    t3 = sorted(t3 + [(t3[extra] + t3[extra + 1]) // 2])
    stim.notes.append("port 3 sends an extra event after its event %d" % extra)

    setup_group(stim, 0, 0, 1, mixed_feeds(stim, len(t0) + 8, 88200))
    setup_group(stim, 1, 3, 2, mixed_feeds(stim, len(t3) + 8, 48000))
    setup_group(stim, 2, 1, 2, mixed_feeds(stim, len(t1) + 8, 48000))
    stim.wait(200)
    stim.run_events(port_events(0, t0) + port_events(1, t1) + port_events(2, t2) + port_events(3, t3))
    stim.check_all()
    stim.end()

    ch = stim.unit.channels[0]
    expect(states_of(stim, 0) == ["ACQ", "WAIT", "ACQ", "LOCKED"] and ch.form == 1,
           "group 0 did not return to WAIT and lock in the transposed form")
    expect(ch.status & am.RANGE_BIT, "group 0 set no RANGE")
    expect(abs(ch.s / 2 ** 32 - 48.0 / 88.2) < 1e-4, "group 0 step off its ratio")
    ch = stim.unit.channels[4]
    expect(states_of(stim, 4) == ["ACQ", "LOCKED"] and ch.form == 1,
           "group 1 did not keep the transposed form")
    ch = stim.unit.channels[8]
    expect(states_of(stim, 8) == ["ACQ", "LOCKED", "MUTE", "WAIT", "ACQ", "LOCKED"] and ch.form == 1,
           "group 2 did not mute past the locked threshold and lock transposed")
    mute = ch.history[2][0]
    period = t2[mute - 1] - t2[mute - 2]
    expect(CLOCK / 43700.0 < period < CLOCK / 43620.0,
           "group 2 muted at an output period of %d cycles" % period)


def scenario_offer(stim, length):
    """Channel resets at the group endpoints. In group 0 the drain stops
    at a frame boundary, an output event puts a frame on offer, and
    channels 0 (whose position is on offer) and 2 (not yet on offer) are
    put in reset: position 0 keeps its sample until taken and position 2
    carries zero. In group 2 the drain stops before the last position of
    a frame and channel 11 is put in reset: its sample and last stay on
    offer. In group 1 channel 5 is put in reset, one input frame is
    accepted while it is in reset (its position discarded), and two more
    during the register clearing after its release, which the channel
    takes from the acknowledge cycle of the release on."""
    stim.write(RAMP_CFG, 1024)
    p44 = CLOCK / 44100.0
    p48 = 7500.0 * (1.0 + 3e-6)
    t0 = stamps(1000, [p44] * length)
    t1 = stamps(333, [p48] * int(t0[-1] / p48))
    setup_group(stim, 0, 0, 1, mixed_feeds(stim, len(t0) + 8, 44100))
    setup_group(stim, 1, 0, 1, mixed_feeds(stim, len(t0) + 8, 44100))
    setup_group(stim, 2, 0, 1, mixed_feeds(stim, len(t0) + 8, 44100))
    stim.wait(200)
    ordered = sorted(port_events(0, t0) + port_events(1, t1), key=lambda e: (e[0], e[1]))
    outputs = [i for i, e in enumerate(ordered) if e[1] == 1]
    inputs = [i for i, e in enumerate(ordered) if e[1] == 0]
    held = {}
    cases = ((0, 0, (0, 2)), (2, 3, (11,)))

    def stop_drain(s):
        s.wait(SETTLE)
        for group, position, _ in cases:
            s.record(OP_DRAIN, group, 2, position)
            s.unit.stop_drain_at(group, position)

    def reset_on_offer(s):
        s.wait(SETTLE)
        for group, position, channels in cases:
            for channel in channels:
                s.write(ch_reg(channel, CH_CTRL), ctrl(True, True, 0, 1))
                keep = channel == 4 * group + position and s.unit.held[group] is not None
                if keep:
                    held[channel] = s.unit.held[group]
                s.record(OP_ACTIVE, channel, 2 if keep else 0)
        # the frames stay on offer for a while before the drain takes them
        s.wait(300)
        for group, _, _ in cases:
            s.record(OP_DRAIN, group, 1)
            s.unit.drain_on[group] = True
        s.unit.settle()

    def release_on_offer(s):
        s.wait(SETTLE)
        for channel in (0, 2, 11):
            s.channel_ctrl(channel, ctrl(True, False, 0, 1))

    def reset_five(s):
        s.wait(SETTLE)
        s.record(OP_FEED, 1, 0)
        s.unit.feed_on[1] = False
        s.channel_ctrl(5, ctrl(True, True, 0, 1), hold_feed=False)

    def release_five(s):
        s.wait(SETTLE)
        free = [am.FIFO - s.unit.channels[c].in_fifo.count for c in (4, 6, 7)]
        expect(min(free) >= 3, "group 1 has no room for three frames")
        s.record(OP_FEED, 1, 2, 1)
        s.unit.feed_frames(1, 1)
        s.write(ch_reg(5, CH_CTRL), ctrl(True, False, 0, 1))
        s.record(OP_ACTIVE, 5, 1)
        # two frames accepted during the clearing, pushed for channel 5
        s.record(OP_FEED, 1, 2, 2)
        s.unit.feed_frames(1, 2)
        expect(s.unit.channels[5].in_fifo.count == 2, "channel 5 did not take two samples")
        s.end_clearing(5)
        s.record(OP_FEED, 1, 1)
        s.unit.feed_on[1] = True
        s.unit.settle()

    quarter = len(outputs) // 4
    first = outputs[quarter]
    hooks = {
        first: stop_drain,
        first + 1: reset_on_offer,
        outputs[quarter + 8]: release_on_offer,
        outputs[2 * quarter]: reset_five,
    }
    hooks[next(i for i in inputs if i > outputs[2 * quarter] + 6)] = release_five
    stim.run_events(ordered, hooks=hooks)
    stim.check_all()
    stim.end()
    expect(sorted(held) == [0, 11] and all(word for word, _ in held.values()),
           "no sample of channels 0 and 11 was held on offer")
    for channel in (0, 2, 5, 11):
        expect(states_of(stim, channel)[-1] == "LOCKED" and states_of(stim, channel).count("LOCKED") == 2,
               "channel %d did not lock again after its reset" % channel)


def scenario_marks(stim, length):
    """Partial sums of the transposed form that a spread finds
    uncorrectable. Group 0 converts 96 kHz on port 0 to 48 kHz on port 1.
    Channel 0 is disabled and channel 1 reset after the spread that finds
    its error and before the entry is emitted. Channel 2 emits its marked
    entry, and channel 3 gets a double flip in an entry already emitted,
    which the next spread into that entry finds."""
    p48 = 7500.0
    p96 = CLOCK / 96000.0
    t1 = stamps(500, [p48] * length)
    t0 = stamps(1000, [p96] * (2 * length))
    setup_group(stim, 0, 0, 1, mixed_feeds(stim, len(t0) + 8, 96000))
    stim.wait(200)
    ordered = sorted(port_events(0, t0) + port_events(1, t1), key=lambda e: (e[0], e[1]))
    n = len(ordered)

    def flip(channel, ahead):
        def hook(s):
            ch = s.unit.channels[channel]
            if ahead is None:
                # the centre of the next spread
                entry = ((((ch.pos + ch.s) * 2) & am.M48) >> 32) % am.DEPTH
            else:
                entry = (ch.last_emit + ahead) % am.DEPTH
            s.wait(SETTLE)
            s.record(OP_FLIP_RAM, channel * am.DEPTH + entry, 11)
            s.unit.flip_buffer(channel, entry)
        return hook

    def disable(s):
        s.wait(SETTLE)
        s.channel_ctrl(0, ctrl(False, False, 0, 1))

    def reset_on(s):
        s.wait(SETTLE)
        s.channel_ctrl(1, ctrl(True, True, 0, 1))

    def reset_off(s):
        s.wait(SETTLE)
        s.channel_ctrl(1, ctrl(True, False, 0, 1))

    first = int(n * 0.45)
    hooks = {
        first: flip(0, None),
        first + 2: disable,
        first + 9: flip(1, None),
        first + 11: reset_on,
        first + 30: reset_off,
        first + 45: flip(2, None),
        first + 60: flip(3, 64),
    }
    stim.run_events(ordered, hooks=hooks)
    stim.check_all()
    stim.end()
    unit = stim.unit
    for channel in range(4):
        expect([e[0] for e in unit.channels[channel].errors] == [am.SYND_BUFFER],
               "channel %d: one partial sum error" % channel)
    expect(not unit.channels[0].active, "channel 0 still enabled")
    expect(states_of(stim, 1)[-1] == "LOCKED" and unit.channels[1].form == 1,
           "channel 1 did not lock again in the transposed form")
    expect(all(unit.channels[c].state == am.LOCKED for c in (2, 3)), "channels 2 and 3 not locked")


def scenario_hbmark(stim, length, flips=True):
    """Double-bit errors in the half-band buffer and in the sample buffer.
    Group 0 converts 44.1 to 48 kHz in the direct form: channel 0 takes a
    flip in its input history and channel 1 in its history at twice the
    input rate. Group 1 converts 96 to 48 kHz in the transposed form:
    channel 4 takes a flip in a partial sum ahead of its spreads, channel 5
    in an even and channel 6 in an odd entry of its decimator history.
    Channels 2, 3 and 7 take none. Every output sample that differs from a
    run without the flips must be zero, and each flip is logged once."""
    stim.write(RAMP_CFG, 1024)
    p44 = CLOCK / 44100.0
    p48 = 7500.0 * (1.0 + 3e-6)
    p96 = CLOCK / 96000.0
    t1 = stamps(333, [p48] * length)
    span = t1[-1]
    t0 = stamps(1000, [p44] * int(span / p44))
    t2 = stamps(1700, [p96] * int(span / p96))
    setup_group(stim, 0, 0, 1, mixed_feeds(stim, len(t0) + 8, 44100))
    setup_group(stim, 1, 2, 1, mixed_feeds(stim, len(t2) + 8, 96000))
    stim.wait(200)
    ordered = sorted(port_events(0, t0) + port_events(1, t1) + port_events(2, t2), key=lambda e: (e[0], e[1]))
    n = len(ordered)
    flipped = {}

    def flip_hb(channel, where):
        def hook(s):
            ch = s.unit.channels[channel]
            if where == "input":
                entry = (ch.in_cnt - 1) % am.HB_HALF
            else:
                r = (ch.out_cnt - 1 - am.LAG) & am.M16
                entry = r % am.HB_HALF + (am.HB_HALF if where == "odd" else 0)
            flipped[channel] = (am.SYND_HALFBAND, channel * 256 + entry)
            if flips:
                s.wait(SETTLE)
                s.record(OP_FLIP_HB, channel, entry, 17)
                s.unit.flip_halfband(channel, entry)
        return hook

    def flip_buffer(channel, where):
        def hook(s):
            ch = s.unit.channels[channel]
            if where == "history":
                # the even entry of the newest input, read by later outputs
                entry = (2 * (ch.in_cnt - 1)) % am.DEPTH
            else:
                # an even sum at the centre of the next spread, which the
                # decimator reads for 74 outputs
                entry = ((((ch.pos + ch.s) * 2) & am.M48) >> 32) % am.DEPTH & ~1
            flipped[channel] = (am.SYND_BUFFER, channel * 256 + entry)
            if flips:
                s.wait(SETTLE)
                s.record(OP_FLIP_RAM, channel * am.DEPTH + entry, 29)
                s.unit.flip_buffer(channel, entry)
        return hook

    first = int(n * 0.6)
    hooks = {
        first: flip_hb(0, "input"),
        first + 20: flip_buffer(1, "history"),
        first + 40: flip_buffer(4, "sum"),
        first + 60: flip_hb(5, "even"),
        first + 80: flip_hb(6, "odd"),
    }
    stim.run_events(ordered, hooks=hooks)
    stim.check_all()
    stim.end()
    if not flips:
        return
    expect(len(flipped) == 5, "a flip hook did not run")
    reference = Stim(stim.name + "_clean", stim.seed)
    scenario_hbmark(reference, length, flips=False)
    for channel in range(8):
        got = stim.unit.drained[channel]
        want = reference.unit.drained[channel]
        expect(len(got) == len(want), "channel %d: output count changed by a flip" % channel)
        changed = [i for i in range(len(got)) if got[i] != want[i]]
        expect(all(got[i][0] == 0 for i in changed), "channel %d: an output reached by a flip is not zero" % channel)
        errors = stim.unit.channels[channel].errors
        if channel in flipped:
            expect(errors == [flipped[channel]], "channel %d: logged %s" % (channel, errors))
            expect(changed, "channel %d: no output reached by its flip" % channel)
            stim.notes.append("channel %d: %d output samples muted, outputs %d to %d"
                              % (channel, len(changed), changed[0], changed[-1]))
        else:
            expect(not errors and not changed, "channel %d: changed without a flip" % channel)
    for channel in (0, 4):
        expect(states_of(stim, channel) == ["ACQ", "LOCKED"], "channel %d did not lock once" % channel)


# -----------------------------------------------------------------------------
# Re-enable while a job of the channel is in flight
# -----------------------------------------------------------------------------
REEN_PORT_A = 0
REEN_PORT_B = 1
REEN_PORT_96 = 2
REEN_PORT_IN = 3
# per group: form, input port, channels toggled (output events on port A)
REEN_GROUPS = ((0, REEN_PORT_IN, (0, 2)), (0, REEN_PORT_IN, (5, 6)),
               (1, REEN_PORT_96, (8, 11)), (1, REEN_PORT_96, (14, 15)))
# cycles from an A instant to the next B instant, from the second write to
# the first poll of RESET, from B to the drain frame that resynchronizes a
# group after a restart, and from there to the next A
REEN_A_TO_B = 1500
REEN_CLEAR_WAIT = 1200
REEN_B_TO_SYNC = 2000
REEN_SYNC_TO_A = 300


def reen_delays(fine, coarse_stop, coarse_step):
    """Delays from an event to the first write: every cycle up to fine,
    then every coarse_step cycles, taken alternately so that a short run
    still spans the whole range."""
    near = list(range(fine))
    far = list(range(fine, coarse_stop, coarse_step))
    order = []
    for index in range(max(len(near), len(far))):
        if index < len(near):
            order.append(near[index])
        if index < len(far):
            order.append(far[index])
    return order


def scenario_reen(stim, length):
    """Channels written with ENABLE = 0 then 1, or RESET = 1 then 0, while
    an event of their own is being processed. Output events at 48 kHz come
    in two instants per period: port 0 (A) carries the toggled channels and
    port 1 (B), half a period later, the other two channels of each group.
    Groups 0 and 1 convert 48.0048 kHz on port 3 in the direct form, groups
    2 and 3 96 kHz on port 2 in the transposed form, whose inputs come in
    both instants. At an A instant one toggled channel gets its two writes,
    the first d cycles after the event reached the converter, with d swept
    per state (WAIT, ACQ, LOCKED) over the processing of the instant. Its
    group's output frame cannot complete before B, so the sample of the
    interrupted event never reaches the DMA, and the restarted channel's
    output must be that of a fresh channel from the acknowledge on. After
    the B jobs the channel is disabled once more, so that the group drains
    the frame it owes without it, and enabled again."""
    stim.write(RAMP_CFG, 4096)
    stim.write(LOCK_CFG, (4 << 16) | (10 << 8) | 16)
    period = 7500
    half = period // 2
    in_period = period / 1.0001
    base = 20000
    sources = {}
    toggled = []
    for group, (form, in_port, channels) in enumerate(REEN_GROUPS):
        rate = 48004.8 if form == 0 else 96000.0
        words = mixed_feeds(stim, 2 * length + 64, rate)
        stim.record(OP_FEED, group, 0)
        stim.unit.feed_on[group] = False
        for i in range(4):
            channel = 4 * group + i
            out_port = REEN_PORT_A if channel in channels else REEN_PORT_B
            sources[channel] = (in_port, out_port)
            stim.unit.feed_words[channel] = words[i]
            stim.write(ch_reg(channel, CH_IRQ_EN), 0 if channel in channels else 0xFF00)
            stim.channel_ctrl(channel, ctrl(True, False, in_port, out_port), hold_feed=False)
        stim.record(OP_FEED, group, 1)
        stim.unit.feed_on[group] = True
        stim.unit.settle()
        toggled.extend(channels)
    stim.wait(200)

    delays = {"WAIT": reen_delays(48, 400, 8), "ACQ": reen_delays(64, 1000, 8),
              "LOCKED": reen_delays(48, 720, 12)}
    used = {state: 0 for state in delays}
    # per channel, the states it is next toggled in
    plan_cycle = ("WAIT", "WAIT", "WAIT", "ACQ", "ACQ", "LOCKED")
    plan = {channel: 0 for channel in toggled}
    runs = {channel: 0 for channel in toggled}
    count = {channel: 0 for channel in toggled}
    first = 0
    unit = stim.unit

    def group_of(channel):
        return channel // 4

    def ready(channel, state):
        ch = unit.channels[channel]
        name = am.STATE_NAMES[ch.state]
        # a channel that has moved on while others took their turns is
        # toggled in the state it has reached
        if name in plan_cycle and plan_cycle.index(name) > plan_cycle.index(state):
            plan[channel] = plan_cycle.index(name)
            state = name
        if name != state:
            return False
        # an ACQ case follows one output event in ACQ, a LOCKED case two
        # and a gain above zero
        if state == "ACQ":
            return runs[channel] >= 1
        if state == "LOCKED":
            return ch.gain > 0 and runs[channel] >= 2
        return True

    def toggle(channel, state, delay, gap, kind):
        group = group_of(channel)
        in_port, out_port = sources[channel]
        offset = ch_reg(channel, CH_CTRL)
        off = ctrl(False, False, in_port, out_port) if kind == "ENABLE" else ctrl(True, True, in_port, out_port)
        on = ctrl(True, False, in_port, out_port)
        others = [unit.channels[c] for c in range(4 * group, 4 * group + 4) if c != channel]
        expect(any(ch.out_fifo.count == 0 for ch in others), "group %d frame complete at A" % group)
        index = len(unit.drained[channel])
        events = unit.channels[channel].events_out
        stim.record(OP_ACTIVE, channel, 0, delay=delay)
        stim.record(OP_WRITE, offset, off, 0, delay=0)
        unit.write(offset, off)
        stim.record(OP_WRITE, offset, on, 0, delay=gap)
        unit.write(offset, on)
        expect(unit.channels[channel].out_fifo.count == 0, "channel %d output FIFO not empty" % channel)
        # the clearing waits for the processor, which serves the whole
        # instant first
        stim.wait(REEN_CLEAR_WAIT)
        stim.end_clearing(channel)
        stim.record(OP_ACTIVE, channel, 1)
        stim.record(OP_FEED, group, 1)
        unit.feed_on[group] = True
        unit.settle()
        stim.cases.append("case %3d  channel %2d  %-6s  %-6s  d %4d  gap %d  output event %5d  first sample %5d"
                          % (len(stim.cases), channel, state, kind, delay, gap, events, index))

    def taken(channels):
        """The DMA has taken exactly the model's samples of each channel so
        far, so a sample pushed late shows up at the case that caused it."""
        for channel in channels:
            stim.record(OP_TAKEN, channel, len(unit.drained[channel]), len(stim.cases) - 1)

    def resync(channel):
        group = group_of(channel)
        in_port, out_port = sources[channel]
        offset = ch_reg(channel, CH_CTRL)
        taken(range(4 * group, 4 * group + 4))
        stim.record(OP_FEED, group, 0)
        unit.feed_on[group] = False
        stim.record(OP_ACTIVE, channel, 0)
        stim.record(OP_WRITE, offset, ctrl(False, False, in_port, out_port), 0)
        unit.write(offset, ctrl(False, False, in_port, out_port))
        expect(all(unit.channels[c].out_fifo.count == 0 for c in range(4 * group, 4 * group + 4)),
               "group %d owes a frame after the resync" % group)
        stim.wait(120)
        stim.record(OP_WRITE, offset, ctrl(True, False, in_port, out_port), 0)
        unit.write(offset, ctrl(True, False, in_port, out_port))
        stim.end_clearing(channel)
        stim.record(OP_ACTIVE, channel, 1)
        stim.record(OP_FEED, group, 1)
        unit.feed_on[group] = True
        unit.settle()

    cases = 0
    for k in range(length):
        t_a = base + k * period
        t_b = t_a + half
        t_in = int(round(base + half - 500 + k * in_period))
        expect(t_a < t_in < t_b, "input event %d outside its half period" % k)
        expect(all(unit.channels[c].out_fifo.count == 0 for c in range(16)),
               "an output FIFO holds a sample at A %d" % k)
        taken(range(16))

        # one toggle at this A instant, channels taken in turn, a channel
        # due in WAIT first because it leaves WAIT after a few events
        pick = None
        for wanted in ("WAIT", "LOCKED", "ACQ"):
            for step in range(len(toggled)):
                channel = toggled[(first + step) % len(toggled)]
                if plan_cycle[plan[channel]] == wanted and ready(channel, wanted):
                    pick = (channel, plan_cycle[plan[channel]])
                    first = (first + step + 1) % len(toggled)
                    break
            if pick:
                break
        if pick:
            group = group_of(pick[0])
            stim.record(OP_FEED, group, 0)
            unit.feed_on[group] = False

        stim.record(OP_EVENT, REEN_PORT_A, t_a)
        stim.record(OP_EVENT, REEN_PORT_96, t_a, delay=0)
        unit.port_events({REEN_PORT_A: t_a, REEN_PORT_96: t_a})
        for channel in toggled:
            runs[channel] = runs[channel] + 1 if am.STATE_NAMES[unit.channels[channel].state] == \
                plan_cycle[plan[channel]] else 0

        if pick:
            channel, state = pick
            order = delays[state]
            delay = order[used[state] % len(order)]
            used[state] += 1
            kind = ("ENABLE", "RESET")[count[channel] % 2]
            toggle(channel, state, delay, cases % 4, kind)
            cases += 1
            count[channel] += 1
            plan[channel] = (plan[channel] + 1) % len(plan_cycle)
            runs[channel] = 0

        stim.wait(REEN_A_TO_B - REEN_CLEAR_WAIT if pick else REEN_A_TO_B)
        stim.record(OP_EVENT, REEN_PORT_B, t_b)
        stim.record(OP_EVENT, REEN_PORT_96, t_b, delay=0)
        stim.record(OP_EVENT, REEN_PORT_IN, t_in, delay=0)
        unit.port_events({REEN_PORT_B: t_b, REEN_PORT_96: t_b, REEN_PORT_IN: t_in})
        stim.wait(REEN_B_TO_SYNC)
        if pick:
            resync(pick[0])
            stim.wait(REEN_SYNC_TO_A)
        else:
            stim.wait(REEN_SYNC_TO_A + 200)

    stim.wait(SETTLE)
    for channel in range(16):
        if channel in toggled:
            stim.read(ch_reg(channel, CH_CTRL))
            stim.read(ch_reg(channel, CH_STATUS), 0x77)
        else:
            stim.check_channel(channel)
    stim.end()

    for channel in range(16):
        if channel in toggled:
            continue
        ch = unit.channels[channel]
        expect(states_of(stim, channel) == ["ACQ", "LOCKED"] and ch.form == REEN_GROUPS[channel // 4][0],
               "channel %d did not lock once in its form" % channel)
    for state, order in delays.items():
        covered = sorted(set(order[:used[state]]))
        expect(covered, "no case in %s" % state)
        stim.notes.append("%s: %d cases, delays %s" % (state, used[state], reen_spans(covered)))
    stim.notes.append("%d cases, see cases.txt" % cases)


def reen_spans(values):
    spans = []
    start = previous = values[0]
    for value in values[1:] + [None]:
        if value is not None and value == previous + 1:
            previous = value
            continue
        spans.append("%d" % start if start == previous else "%d-%d" % (start, previous))
        if value is not None:
            start = previous = value
    return " ".join(spans)


SCENARIOS = {
    "tb_asrc": (scenario_faults, 370),
    "tb_asrc_ratios": (scenario_ratios, 640),
    "tb_asrc_random": (scenario_random, 640),
    "tb_asrc_full": (scenario_full, 300),
    "tb_asrc_switch": (scenario_switch, 660),
    "tb_asrc_band": (scenario_band, 700),
    "tb_asrc_lock": (scenario_lock, 420),
    "tb_asrc_evt": (scenario_overflow, 900),
    "tb_asrc_edge": (scenario_edge, 640),
    "tb_asrc_gen": (scenario_generators, 300),
    "tb_asrc_loss": (scenario_loss, 700),
    "tb_asrc_fsync": (scenario_fsync, 900),
    "tb_asrc_offer": (scenario_offer, 700),
    "tb_asrc_mark": (scenario_marks, 400),
    "tb_asrc_thdn": (scenario_thdn, 10400),
    "tb_asrc_thdn_high": (scenario_thdn_high, 3000),
    "tb_asrc_thdn_near": (scenario_thdn_near, 3000),
    "tb_asrc_burst": (scenario_burst, 600),
    "tb_asrc_hist": (scenario_history, 1000),
    "tb_asrc_onset": (scenario_onset, 1000),
    "tb_asrc_hbmark": (scenario_hbmark, 700),
    "tb_asrc_relock": (scenario_relock, 1400),
    "tb_asrc_reen": (scenario_reen, 1400),
}


def build(name, seed=1, length=None):
    scenario, default = SCENARIOS[name]
    stim = Stim(name, seed)
    scenario(stim, length or default)
    return stim


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=sorted(SCENARIOS))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--length", type=int, default=0)
    parser.add_argument("--summary", action="store_true")
    args = parser.parse_args()
    stim = build(args.test, args.seed, args.length or None)
    stim.write_files(args.out)
    outs = sum(len(d) for d in stim.unit.drained)
    print("%s: %d records, %d output samples, %d parity errors"
          % (args.test, len(stim.records), outs,
             sum(len(ch.errors) for ch in stim.unit.channels)))
    for line in stim.notes:
        print(line)
    if args.summary:
        for ch in stim.unit.channels:
            if not ch.events_out and not ch.events_in:
                continue
            print("ch%-2d %-6s form %d gain %5d status %04x outs %5d errs %d S %.6f history %s"
                  % (ch.index, am.STATE_NAMES[ch.state], ch.form, ch.gain, ch.read_status(),
                     len(stim.unit.drained[ch.index]), len(ch.errors), ch.s / 2 ** 32,
                     " ".join("%d/%d:%s" % h for h in ch.history)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
