#!/usr/bin/env python3
# =============================================================================
# asrc_model.py : bit-exact model of the sample-rate converter
# =============================================================================
"""Channel arithmetic, states, FIFOs and status of the converter, following
the Sample-Rate Converter specification bit for bit. The unit model takes
port events, register writes, feed and drain control and buffer flips in the
order they reach the converter."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "scripts"))

# =============================================================================
# Constants
# =============================================================================
TAPS = 12
DEGREE = 5
HB_TAPS = 80
HB_MID = 39
DELAY = 5
LAG = 10
DEPTH = 64
HB_DEPTH = 256
HB_HALF = 128
FILL = 90
FILL_MAX = 127
FIFO = 4
S_MIN = 1 << 30
S_MAX = 0x1_0147_AE14
S_MAX_DIR = 0x1_FFFF_FFFF
EDGE = 18000
H_LOCK = 1 << 26
UNITY = 32768
CHANNELS = 16
GROUPS = 4

WAIT, ACQ, LOCKED, MUTE, HOLD = range(5)
STATE_NAMES = ("WAIT", "ACQ", "LOCKED", "MUTE", "HOLD")

# CH_STATUS event bits
LOCK_BIT = 1 << 8
UNLOCK_BIT = 1 << 9
PAR_ERR_BIT = 1 << 10
IN_UNF_BIT = 1 << 11
OUT_OVF_BIT = 1 << 12
EVT_OVF_BIT = 1 << 13
RANGE_BIT = 1 << 14
LOSS_BIT = 1 << 15

# parity error syndromes
SYND_BUFFER = 0x01
SYND_IN_FIFO = 0x02
SYND_OUT_FIFO = 0x03
SYND_HALFBAND = 0x04

# sample buffer entry: good, uncorrectable, or marked after its error was
# logged by a spread
CLEAN = 0
FRESH = 1
LOGGED = 2

M16 = (1 << 16) - 1
M32 = (1 << 32) - 1
M34 = (1 << 34) - 1
M40 = (1 << 40) - 1
M48 = (1 << 48) - 1


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat24(value):
    return max(-(1 << 23), min((1 << 23) - 1, value))


def parity(value):
    return bin(value).count("1") & 1


def out_word(y):
    """Endpoint word of sample y and its even parity bit."""
    word = (y & 0xFF_FFFF) << 8
    return word, parity(word)


def in_sample(word):
    """Signed 24-bit sample of a 32-bit endpoint word."""
    return signed(word >> 8, 24)


def form_rule(t_in, t_out):
    """Form and S0 of the acquisition rule on two event periods."""
    if t_out <= t_in:
        return 0, (t_out << 24) // t_in if t_in else 0
    r0 = (t_in << 24) // t_out
    if r0 > 1 << 23 and (t_in << 24) <= (r0 - (1 << 23)) * EDGE:
        return 0, (t_out << 24) // t_in
    return 1, r0


def load_coefficients():
    from asrc_coef import coefficients  # noqa: E402
    table = coefficients()
    coef = [[int(table[m][s]) for s in range(TAPS)] for m in range(DEGREE + 1)]
    return coef


def load_halfband():
    """The 80 taps g_j of the computed half-band phase."""
    from asrc_coef import halfband  # noqa: E402
    table = [int(value) for value in halfband()]
    return [table[min(j, HB_TAPS - 1 - j)] for j in range(HB_TAPS)]


# =============================================================================
# Configuration
# =============================================================================
class Config:
    def __init__(self):
        self.gen_en = 0
        self.lock_cfg = 0x0004_0A40
        self.gain_cfg = 0x1008_0602
        self.ramp_cfg = 0x100

    @property
    def lock_count(self):
        return (self.lock_cfg & 0xFF) or 256

    @property
    def lock_sh(self):
        return (self.lock_cfg >> 8) & 0x1F

    @property
    def unlock_sh(self):
        return (self.lock_cfg >> 16) & 0x1F

    def gains(self, tracking):
        shift = 16 if tracking else 0
        kp = (self.gain_cfg >> shift) & 0x1F
        ki = (self.gain_cfg >> (shift + 8)) & 0x1F
        return kp, ki

    @property
    def step(self):
        return self.ramp_cfg & 0x1_FFFF


# =============================================================================
# Sample FIFO with slot numbers and parity
# =============================================================================
class Fifo:
    def __init__(self):
        self.clear()

    def clear(self):
        self.slots = [(0, 0)] * FIFO
        self.bad = [False] * FIFO
        self.rd = 0
        self.count = 0

    def full(self):
        return self.count == FIFO

    def push(self, word, par):
        slot = (self.rd + self.count) % FIFO
        self.slots[slot] = (word, par)
        self.bad[slot] = parity(word) != par
        self.count += 1

    def pop(self):
        slot = self.rd
        word, _ = self.slots[slot]
        bad = self.bad[slot]
        self.rd = (self.rd + 1) % FIFO
        self.count -= 1
        return word, bad, slot

    def flip(self, slot):
        self.bad[slot] = not self.bad[slot]


# =============================================================================
# Channel
# =============================================================================
class Channel:
    def __init__(self, index, unit):
        self.index = index
        self.unit = unit
        self.enable = False
        self.reset = False
        self.in_src = 0
        self.out_src = 0
        self.irq_en = 0
        self.status = 0
        self.unlocks = 0
        self.slips = 0
        self.samples = 0
        self.state = WAIT
        self.form = 0
        self.s = 0
        self.e = 0
        self.pos = 0
        self.pos_valid = False
        self.gain = 0
        self.lock_run = 0
        self.last_emit = 0
        self.in_t = [0, 0]
        self.out_t = [0, 0]
        self.in_cnt = 0
        self.out_cnt = 0
        self.seen_in = 0
        self.seen_out = 0
        self.fill = 0
        self.clear_buffers()
        self.in_fifo = Fifo()
        self.out_fifo = Fifo()
        # observed by the testbench
        self.outputs = []
        # samples before the gain, one for every output event
        self.raw = []
        self.errors = []
        self.irq_sets = 0
        self.trace = []
        # (output events, input events, state) at each change of state
        self.history = []
        self.events_in = 0
        self.events_out = 0
        self.marked = False

    # -------------------------------------------------------------------------
    # control
    # -------------------------------------------------------------------------
    @property
    def active(self):
        return self.enable and not self.reset

    def write_ctrl(self, value):
        was_active = self.active
        self.enable = bool(value & 1)
        self.reset = bool(value & 2)
        self.in_src = (value >> 4) & 7
        self.out_src = (value >> 8) & 7
        if not self.active:
            self.in_fifo.clear()
            self.out_fifo.clear()
        elif not was_active:
            self.restart()

    def read_ctrl(self):
        return (int(self.enable) | (int(self.reset) << 1) | (self.in_src << 4) |
                (self.out_src << 8))

    def restart(self):
        self.marked = False
        self.in_cnt = 0
        self.out_cnt = 0
        self.in_fifo.clear()
        self.out_fifo.clear()
        self.gain = 0
        self.enter_wait()

    def clear_buffers(self):
        self.buffer = [0] * DEPTH
        self.buffer_bad = [CLEAN] * DEPTH
        self.hb = [0] * HB_DEPTH
        self.hb_bad = [CLEAN] * HB_DEPTH
        self.fill = 0

    def enter_wait(self):
        self.state = WAIT
        self.clear_buffers()
        self.gain = 0
        self.seen_in = 0
        self.seen_out = 0

    def set_status(self, bits):
        if bits & self.irq_en:
            self.irq_sets += 1
        self.status |= bits

    def drop(self):
        self.set_status(EVT_OVF_BIT)
        self.slip()
        self.marked = True

    def slip(self):
        self.slips = min(self.slips + 1, M16)

    def count_fill(self):
        self.fill = min(self.fill + 1, FILL_MAX)

    def parity_error(self, syndrome, entry):
        self.errors.append((syndrome, self.index * 256 + entry))
        self.unit.par_cnt = min(self.unit.par_cnt + 1, M16)
        self.set_status(PAR_ERR_BIT)

    def read_status(self):
        value = self.status
        value |= int(self.state == LOCKED)
        value |= self.form << 1
        value |= int(self.gain == 0) << 2
        value |= self.state << 4
        return value

    # -------------------------------------------------------------------------
    # events
    # -------------------------------------------------------------------------
    def input_event(self, t):
        self.events_in += 1
        if self.in_fifo.count == 0:
            x = 0
            self.set_status(IN_UNF_BIT)
            self.slip()
        else:
            word, bad, slot = self.in_fifo.pop()
            if bad:
                x = 0
                self.parity_error(SYND_IN_FIFO, slot)
            else:
                x = in_sample(word)
        k = self.in_cnt
        self.in_t = [self.in_t[1], t & M32]
        self.in_cnt = (self.in_cnt + 1) & M16

        if self.marked:
            self.marked = False
            self.enter_wait()
        elif self.state in (ACQ, LOCKED, MUTE, HOLD):
            if self.lost(t, self.out_t):
                self.set_status(LOSS_BIT)
                self.enter_wait()

        if self.form == 0 or self.state == WAIT:
            self.hb[k % HB_HALF] = x & M40
            self.hb_bad[k % HB_HALF] = CLEAN
            self.halfband_up(k)
            self.count_fill()

        if self.form == 1 and self.state in (ACQ, LOCKED, MUTE):
            self.run_loop(t, self.out_t, self.out_cnt)
            if self.state in (ACQ, LOCKED, MUTE):
                self.spread(x)

        if self.state == WAIT:
            self.seen_in += 1
            self.try_choice()

    def output_event(self, t):
        self.events_out += 1
        c = self.out_cnt
        self.out_t = [self.out_t[1], t & M32]
        self.out_cnt = (self.out_cnt + 1) & M16

        # a marked event's sample is zero and the buffer is cleared after it
        clear_after = self.marked
        if self.marked:
            self.marked = False
            self.state = WAIT
            self.gain = 0
            self.seen_in = 0
            self.seen_out = 0
        elif self.state in (ACQ, LOCKED, MUTE):
            if self.lost(t, self.in_t):
                self.set_status(LOSS_BIT)
                self.state = HOLD

        if self.form == 0 and self.state in (ACQ, LOCKED, MUTE):
            self.run_loop(t, self.in_t, self.in_cnt)

        if self.state == WAIT:
            y = 0
        elif self.form == 0:
            y = self.interpolate()
        else:
            y = self.emit(c)

        self.raw.append(y)
        self.step_gain()
        value = (y * self.gain) >> 15
        self.push_output(value)
        if self.state in (MUTE, HOLD) and self.gain == 0:
            self.enter_wait()
        if clear_after:
            self.clear_buffers()

        if self.state == WAIT:
            self.seen_out += 1
            self.try_choice()

    @staticmethod
    def lost(t, times):
        period = (times[1] - times[0]) & M32
        return ((t - times[1]) & M32) >= 2 * period

    def push_output(self, value):
        word, par = out_word(value)
        self.trace.append((STATE_NAMES[self.state], self.gain, value))
        if self.out_fifo.full():
            self.set_status(OUT_OVF_BIT)
            self.slip()
            return
        self.out_fifo.push(word, par)
        self.samples = (self.samples + 1) & M32

    # -------------------------------------------------------------------------
    # acquisition
    # -------------------------------------------------------------------------
    def try_choice(self):
        if self.seen_in < 2 or self.seen_out < 2:
            return
        form, s0 = form_rule(*self.periods())
        if s0 < (1 << 22):
            self.set_status(RANGE_BIT)
            return
        self.form = form
        self.s = s0 << 8
        self.lock_run = 0
        self.pos_valid = False
        self.state = ACQ
        if form == 1:
            self.clear_buffers()
            self.last_emit = (2 * (self.out_cnt - LAG) - 1) & M16

    def periods(self):
        return (self.in_t[1] - self.in_t[0]) & M32, (self.out_t[1] - self.out_t[0]) & M32

    def past_locked_threshold(self):
        """Direct form only: the form rule would choose the transposed form
        for the step less the hysteresis."""
        t_out = self.periods()[1]
        step = self.s - H_LOCK
        return step > 1 << 32 and ((1 << 33) - step) * EDGE < t_out << 33

    # -------------------------------------------------------------------------
    # loop
    # -------------------------------------------------------------------------
    def run_loop(self, t, ref_t, ref_cnt):
        cfg = self.unit.cfg
        period = (ref_t[1] - ref_t[0]) & M32
        dt = (t - ref_t[1]) & M32
        frac = (dt << 24) // period if period else 0
        m = ((((ref_cnt - 1) & M16) << 32) + (frac << 8)) & M48
        target = (m - (DELAY << 32)) & M48
        if not self.pos_valid:
            self.pos = target
            self.e = 0
            self.pos_valid = True
            return
        kp, ki = cfg.gains(self.state == LOCKED)
        pred = (self.pos + self.s) & M48
        e = signed(target - pred, 48)
        self.e = e
        self.s = (self.s + (e >> ki)) & M34
        self.pos = (pred + (e >> kp)) & M48

        magnitude = abs(e)
        in_band = S_MIN <= self.s <= (S_MAX_DIR if self.form == 0 else S_MAX)
        if self.state == ACQ:
            if not in_band:
                self.set_status(RANGE_BIT)
                self.enter_wait()
                return
            if magnitude < (1 << (32 - cfg.lock_sh)):
                self.lock_run += 1
            else:
                self.lock_run = 0
            if self.lock_run >= cfg.lock_count:
                if self.form == 0 and self.past_locked_threshold():
                    self.set_status(RANGE_BIT)
                    self.enter_wait()
                elif self.fill < FILL:
                    # the history is not yet full: the count waits one short
                    self.lock_run = cfg.lock_count - 1
                else:
                    self.state = LOCKED
                    self.set_status(LOCK_BIT)
        elif self.state == LOCKED:
            past = self.form == 0 and self.past_locked_threshold()
            if magnitude >= (1 << (32 - cfg.unlock_sh)) or not in_band or past:
                self.state = MUTE
                self.set_status(UNLOCK_BIT)
                self.unlocks = min(self.unlocks + 1, M16)

    # -------------------------------------------------------------------------
    # storage reads: the first reader of an uncorrectable entry logs it and
    # writes it back marked
    # -------------------------------------------------------------------------
    def read_buffer(self, entry):
        """Data of a sample buffer entry and whether it is uncorrectable."""
        if self.buffer_bad[entry] == FRESH:
            self.parity_error(SYND_BUFFER, entry)
            self.buffer_bad[entry] = LOGGED
        return signed(self.buffer[entry], 40), self.buffer_bad[entry] != CLEAN

    def read_hb(self, entry):
        """Data of a half-band buffer entry and whether it is uncorrectable."""
        if self.hb_bad[entry] == FRESH:
            self.parity_error(SYND_HALFBAND, entry)
            self.hb_bad[entry] = LOGGED
        return signed(self.hb[entry], 40), self.hb_bad[entry] != CLEAN

    # -------------------------------------------------------------------------
    # direct form
    # -------------------------------------------------------------------------
    def halfband_up(self, k):
        """Half-band interpolation of input k into the history at twice the
        input rate."""
        taps = self.unit.halfband
        words = [self.read_hb((k - j) % HB_HALF) for j in range(HB_TAPS)]
        acc = sum(taps[j] * words[j][0] for j in range(HB_TAPS))
        even = signed(acc >> 20, 40)
        odd = signed(words[HB_MID][0] << 6, 40)
        bad_even = any(bad for _, bad in words)
        bad_odd = words[HB_MID][1]
        for entry, value, bad in (((2 * k) % DEPTH, even, bad_even),
                                  ((2 * k + 1) % DEPTH, odd, bad_odd)):
            self.buffer[entry] = value & M40
            self.buffer_bad[entry] = LOGGED if bad else CLEAN

    def interpolate(self):
        coef = self.unit.coef
        p = (2 * self.pos) & M48
        n = p >> 32
        mu = (p >> 8) & 0xFF_FFFF
        words = [self.read_buffer((n - 5 + i) % DEPTH) for i in range(TAPS)]
        if any(bad for _, bad in words):
            return 0
        x = [value for value, _ in words]
        v = []
        for m in range(DEGREE + 1):
            acc = sum(coef[m][TAPS - 1 - i] * x[i] for i in range(TAPS))
            v.append(signed(acc >> 24, 40))
        t = v[DEGREE]
        for m in range(DEGREE - 1, -1, -1):
            t = signed(v[m] + ((t * mu) >> 24), 40)
        return sat24((t + 32) >> 6)

    # -------------------------------------------------------------------------
    # transposed form
    # -------------------------------------------------------------------------
    def spread(self, x):
        coef = self.unit.coef
        q = (2 * self.pos) & M48
        whole = q >> 32
        frac = (q >> 8) & 0xFF_FFFF
        u = [x << 6]
        for _ in range(DEGREE):
            u.append((u[-1] * frac) >> 24)
        for i in range(TAPS):
            j = (whole - 5 + i) & M16
            ahead = (j - self.last_emit) & M16
            if not 1 <= ahead <= 63:
                continue
            b = sum(coef[m][TAPS - 1 - i] * u[m] for m in range(DEGREE + 1))
            entry = j % DEPTH
            if self.buffer_bad[entry] == FRESH:
                self.parity_error(SYND_BUFFER, entry)
                self.buffer_bad[entry] = LOGGED
            self.buffer[entry] = (self.buffer[entry] + (b >> 24)) & M40

    def emit(self, c):
        r = (c - LAG) & M16
        step = self.s >> 8
        for index, target in ((2 * r, r % HB_HALF), (2 * r + 1, HB_HALF + r % HB_HALF)):
            j = index & M16
            entry = j % DEPTH
            p, bad = self.read_buffer(entry)
            self.buffer[entry] = 0
            self.buffer_bad[entry] = CLEAN
            self.hb[target] = signed((p * step) >> 23, 40) & M40
            self.hb_bad[target] = LOGGED if bad else CLEAN
            self.last_emit = j
        self.count_fill()

        taps = self.unit.halfband
        words = [self.read_hb((r - j) % HB_HALF) for j in range(HB_TAPS)]
        middle = self.read_hb(HB_HALF + (r - HB_MID - 1) % HB_HALF)
        if middle[1] or any(bad for _, bad in words):
            return 0
        acc = sum(taps[j] * words[j][0] for j in range(HB_TAPS)) + (middle[0] << 26)
        z = acc >> 27
        return sat24((z + 32) >> 6)

    # -------------------------------------------------------------------------
    # gain
    # -------------------------------------------------------------------------
    def step_gain(self):
        step = self.unit.cfg.step
        if self.state in (WAIT, ACQ):
            self.gain = 0
        elif self.state == LOCKED:
            self.gain = min(UNITY, self.gain + step)
        else:
            self.gain = max(0, self.gain - step)


# =============================================================================
# Unit
# =============================================================================
class Unit:
    """Sixteen channels, the group feeds and drains, and window 9."""

    def __init__(self, coef=None, halfband=None):
        self.coef = coef if coef is not None else load_coefficients()
        self.halfband = halfband if halfband is not None else load_halfband()
        self.cfg = Config()
        self.par_cnt = 0
        self.channels = [Channel(c, self) for c in range(CHANNELS)]
        # per channel the input words and parity bits still to be fed
        self.feed_words = [[] for _ in range(CHANNELS)]
        self.feed_next = [0] * CHANNELS
        self.feed_on = [True] * GROUPS
        self.drain_on = [True] * GROUPS
        self.drained = [[] for _ in range(CHANNELS)]
        # the position at which a stopped drain waits, whether a frame has
        # come on offer there, and the payload of that position kept
        # through a reset of its channel
        self.offer_pos = [None] * GROUPS
        self.offered = [False] * GROUPS
        self.carried = [set() for _ in range(GROUPS)]
        self.held = [None] * GROUPS
        # rate generators: period and next event time, 8 fractional bits
        self.gen_period = [0] * GROUPS
        self.gen_next = [None] * GROUPS

    # -------------------------------------------------------------------------
    # endpoints
    # -------------------------------------------------------------------------
    def group(self, g):
        return self.channels[4 * g:4 * g + 4]

    def feed(self):
        """Push whole input frames while every active channel has room."""
        for g in range(GROUPS):
            if not self.feed_on[g]:
                continue
            members = [ch for ch in self.group(g) if ch.active]
            while members and all(not ch.in_fifo.full() for ch in members):
                self.push_frame(members)

    def feed_frames(self, g, count):
        """Pushes count whole input frames of a group now."""
        members = [ch for ch in self.group(g) if ch.active]
        for _ in range(count):
            if not members or any(ch.in_fifo.full() for ch in members):
                raise ValueError("group %d has no room for a frame" % g)
            self.push_frame(members)

    def push_frame(self, members):
        for ch in members:
            words = self.feed_words[ch.index]
            index = self.feed_next[ch.index]
            word, par = words[index] if index < len(words) else (0, 0)
            self.feed_next[ch.index] += 1
            ch.in_fifo.push(word, par)

    def drain(self):
        """Pop whole output frames while every active channel has a sample."""
        for g in range(GROUPS):
            members = [ch for ch in self.group(g) if ch.active]
            position = self.offer_pos[g]
            complete = members and all(ch.out_fifo.count for ch in members)
            if not self.drain_on[g]:
                # the positions before the stop are taken
                if position is not None and not self.offered[g] and complete:
                    self.take(members, 0, position)
                    self.offered[g] = True
                    self.carried[g] = {ch.index for ch in members}
                continue
            if self.offered[g]:
                if self.held[g] is not None:
                    self.drained[4 * g + position].append(self.held[g])
                    self.held[g] = None
                    position += 1
                # only channels active since the offer give their samples
                carried = [ch for ch in members if ch.index in self.carried[g]]
                self.take(carried, position, 4)
            self.offer_pos[g] = None
            self.offered[g] = False
            while members and all(ch.out_fifo.count for ch in members):
                self.take(members, 0, 4)

    def take(self, members, first, stop):
        """Takes positions first to stop - 1 of a frame."""
        for ch in members:
            if not first <= ch.index % 4 < stop:
                continue
            word, bad, slot = ch.out_fifo.pop()
            if bad:
                ch.parity_error(SYND_OUT_FIFO, slot)
                word = 0
            self.drained[ch.index].append((word, parity(word)))

    def stop_drain_at(self, g, position):
        """The group's drain, with no frame begun, takes the positions of
        its next frame before the given one and stops, so that position
        waits on offer."""
        self.settle()
        self.drain_on[g] = False
        self.offer_pos[g] = position
        self.offered[g] = False

    def hold_offer(self, ch):
        """A channel leaves the endpoint: the payload of its position stays
        if that position is on offer."""
        g = ch.index // 4
        on_offer = self.offered[g] and ch.index == 4 * g + self.offer_pos[g] and ch.active
        self.carried[g].discard(ch.index)
        if on_offer and self.held[g] is None:
            # an entry failing parity is offered as zero, and no error is
            # logged for the held payload
            word, bad, _slot = ch.out_fifo.pop()
            if bad:
                word = 0
            self.held[g] = (word, parity(word))

    def settle(self):
        self.drain()
        self.feed()

    # -------------------------------------------------------------------------
    # events of one cycle: {source: timestamp}, ports 0 to 3, generators 4 to 7
    # -------------------------------------------------------------------------
    def port_events(self, stamps, drops=None):
        """drops maps a channel to the kinds of its events ("in", "out")
        that find its queue full in this cycle."""
        self.settle()
        for ch in self.channels:
            if not ch.active:
                continue
            before = ch.state
            dropped = drops.get(ch.index, ()) if drops else ()
            for kind, source in (("in", ch.in_src), ("out", ch.out_src)):
                if source not in stamps:
                    continue
                if kind in dropped:
                    ch.drop()
                elif kind == "in":
                    ch.input_event(stamps[source])
                else:
                    ch.output_event(stamps[source])
            if ch.state != before:
                ch.history.append((ch.events_out, ch.events_in, STATE_NAMES[ch.state]))
        self.settle()

    # -------------------------------------------------------------------------
    # registers
    # -------------------------------------------------------------------------
    RW_OFFSETS = (0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x018, 0x01C)
    RW_FIELDS = (0x00, 0x08)

    def write(self, offset, value, strobes=0xF):
        """A register write; read-write registers take only the bytes whose
        strobes are set."""
        mask = sum(0xFF << (8 * b) for b in range(4) if strobes >> b & 1)
        rw = offset in self.RW_OFFSETS or (offset >= 0x100 and (offset & 0x1F) in self.RW_FIELDS)
        if rw and mask != M32:
            old = self.read(offset)
            value = (old & ~mask) | (value & mask)
        self.settle()
        if offset >= 0x100:
            ch = self.channels[(offset - 0x100) >> 5]
            field = offset & 0x1F
            if field == 0x00:
                if not (value & 1) or value & 2:
                    self.hold_offer(ch)
                ch.write_ctrl(value)
            elif field == 0x04:
                ch.status &= ~(value & 0xFF00)
            elif field == 0x08:
                ch.irq_en = value & 0xFF00
            elif field == 0x18:
                ch.unlocks = 0
                ch.slips = 0
            elif field == 0x1C:
                ch.samples = 0
        elif offset == 0x000:
            self.cfg.gen_en = value & 0xF
            for g in range(GROUPS):
                if not self.cfg.gen_en >> g & 1:
                    self.gen_next[g] = None
        elif 0x010 <= offset < 0x020:
            self.gen_period[(offset - 0x010) >> 2] = value & M32
        elif offset == 0x004:
            self.cfg.lock_cfg = value & 0x001F_1FFF
        elif offset == 0x008:
            self.cfg.gain_cfg = value & 0x1F1F_1F1F
        elif offset == 0x00C:
            self.cfg.ramp_cfg = value & 0x1_FFFF
        elif offset == 0x030:
            self.par_cnt = 0
        self.settle()

    def read(self, offset):
        """Value of a register whose contents the model knows, else None."""
        self.settle()
        if offset >= 0x100:
            ch = self.channels[(offset - 0x100) >> 5]
            field = offset & 0x1F
            return {
                0x00: ch.read_ctrl(),
                0x04: ch.read_status(),
                0x08: ch.irq_en,
                0x0C: (ch.s >> 2) & M32,
                0x10: (ch.e >> 16) & M32,
                0x14: ch.gain,
                0x18: ch.unlocks | (ch.slips << 16),
                0x1C: ch.samples,
            }.get(field)
        return {
            0x000: self.cfg.gen_en,
            0x010: self.gen_period[0],
            0x014: self.gen_period[1],
            0x018: self.gen_period[2],
            0x01C: self.gen_period[3],
            0x004: self.cfg.lock_cfg,
            0x008: self.cfg.gain_cfg,
            0x00C: self.cfg.ramp_cfg,
            0x02C: self.irq_summary(),
            0x030: self.par_cnt,
        }.get(offset)

    # -------------------------------------------------------------------------
    # rate generators
    # -------------------------------------------------------------------------
    def start_generators(self, cycle):
        """Arms every enabled generator that is not running, as at the core
        cycle count at which its GEN_EN bit took effect."""
        for g in range(GROUPS):
            if self.cfg.gen_en >> g & 1 and self.gen_next[g] is None:
                self.gen_next[g] = (cycle << 8) + self.gen_period[g]

    def generator_events(self, until):
        """Events of the running generators up to and including core cycle
        count until, in time order: a list of (count, source)."""
        events = []
        for g in range(GROUPS):
            if self.gen_next[g] is None or self.gen_period[g] == 0:
                continue
            while self.gen_next[g] >> 8 <= until:
                events.append(((self.gen_next[g] >> 8) & M32, 4 + g))
                self.gen_next[g] += self.gen_period[g]
        return sorted(events)

    def irq_summary(self):
        return sum(1 << ch.index for ch in self.channels if ch.status & ch.irq_en)

    # -------------------------------------------------------------------------
    # backdoor
    # -------------------------------------------------------------------------
    def flip_buffer(self, channel, entry):
        ch = self.channels[channel]
        ch.buffer_bad[entry] = FRESH if ch.buffer_bad[entry] == CLEAN else CLEAN

    def flip_halfband(self, channel, entry):
        ch = self.channels[channel]
        ch.hb_bad[entry] = FRESH if ch.hb_bad[entry] == CLEAN else CLEAN

    def flip_out_fifo(self, channel, slot):
        self.channels[channel].out_fifo.flip(slot)
