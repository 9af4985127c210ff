#!/usr/bin/env python3
# =============================================================================
# asrc_replay.py : runs the converter model on a top-level trace
# =============================================================================
"""Replays the events, register writes and input samples that reached the
converter in the top-level test through the bit-exact model, writes the
model's output frames, one line a group frame in the order the converter
gave them, and compares them with the frames the converter gave.

Trace lines (hex fields, cycles from the release of rst_n):
    E cycle port time       frame event of a port
    W cycle addr data       register write acknowledged without error
    I cycle group data par  input sample taken by a group
    O cycle group data par  output sample taken from a group
    R cycle                 first cycle in which the converter's rst_n is high

Every item is replayed in the cycle the trace gives it, in the order
register writes, input samples, output samples, events. A register write
takes effect in the cycle of its acknowledge, and an input event is given
the samples its group accepted in or before its arrival cycle
(Sample-Rate Converter, section Order and queue), so the model decides
every sample, also the first input of a channel that leaves reset while
its group runs.

Rate generator events do not appear at the converter's ports. The model
makes them from the GEN_PERIOD and GEN_EN writes: a generator enabled by
a write reads the cycle count of the write's acknowledge, and an event
reaches the channel queues in the cycle in which the count equals its
time. The count is zero in the first cycle after the converter's rst_n is
released, the cycle of the R line, and the ports' timestamps count from
the same cycle.

An input sample taken while a channel that has just been enabled or
released clears its buffer depends on timing the specification leaves
open. It is reported and fails the run, because the test is laid out to
avoid it.

Exit status: 0 when every frame matched, 1 on a mismatch, a sample taken
during a clearing or a trace the replay can't read."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "asrc"))
import asrc_model  # noqa: E402

GEN_MIN_PERIOD = 1024 << 8
M32 = (1 << 32) - 1
CLEAR_MARGIN = 80       # cycles after a channel starts, its 64-cycle clearing
WINDOW_MASK = 0xFFF
GROUP_SIZE = 4
MAX_REPORTS = 12


# order of the items of one cycle
ORDER = {"R": 0, "W": 1, "I": 2, "O": 3, "E": 4}


class Replay:
    def __init__(self):
        self.generated = 0
        self.unit = asrc_model.Unit()
        self.unit.feed_on = [False] * asrc_model.GROUPS
        self.unit.drain_on = [False] * asrc_model.GROUPS
        self.problems = []
        self.in_position = [0] * asrc_model.GROUPS
        self.out_position = [0] * asrc_model.GROUPS
        self.out_frame = [[] for _ in range(asrc_model.GROUPS)]
        self.expected = []
        self.mismatches = 0
        self.frames = [0] * asrc_model.GROUPS
        self.events = [[0, 0] for _ in range(asrc_model.CHANNELS)]
        self.underflows = [0] * asrc_model.CHANNELS
        self.sound = [0] * asrc_model.CHANNELS
        self.first_sound = [None] * asrc_model.CHANNELS
        self.zeroed = [0] * asrc_model.CHANNELS
        self.resets = []

    def problem(self, text):
        self.problems.append(text)

    # -------------------------------------------------------------------------
    # trace
    # -------------------------------------------------------------------------
    @staticmethod
    def read(path):
        items = []
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split()
                if not fields:
                    continue
                kind = fields[0]
                try:
                    if kind == "E" and len(fields) == 4:
                        items.append((int(fields[1]), ORDER[kind], kind, int(fields[2]), int(fields[3], 16)))
                    elif kind == "W" and len(fields) == 4:
                        items.append((int(fields[1]), ORDER[kind], kind, int(fields[2], 16), int(fields[3], 16)))
                    elif kind == "R" and len(fields) == 2:
                        items.append((int(fields[1]), ORDER[kind], kind, 0, 0))
                    elif kind in ("I", "O") and len(fields) == 5:
                        items.append((int(fields[1]), ORDER[kind], kind, int(fields[2]),
                                      (int(fields[3], 16), int(fields[4]))))
                    else:
                        raise ValueError
                except ValueError:
                    raise SystemExit("%s:%d: unreadable trace line: %s" % (path, number, line.strip()))
        items.sort(key=lambda item: (item[0], item[1]))
        return items

    # -------------------------------------------------------------------------
    # layout
    # -------------------------------------------------------------------------
    def check_clearing(self, items):
        """Flags input samples of a group taken while one of its channels
        clears after an enabling CH_CTRL write."""
        active = [False] * asrc_model.CHANNELS
        starts = []
        for cycle, _, kind, addr, data in items:
            offset = addr & WINDOW_MASK if kind == "W" else 0
            if kind != "W" or offset < 0x100 or offset & 0x1F:
                continue
            channel = (offset - 0x100) >> 5
            now = bool(data & 1) and not data & 2
            if now and not active[channel]:
                starts.append((cycle, channel))
            active[channel] = now
        for cycle, channel in starts:
            group = channel // GROUP_SIZE
            for other, _, kind, field, _ in items:
                if kind == "I" and field == group and 0 <= other - cycle <= CLEAR_MARGIN:
                    self.problem("cycle %d: group %d sample %d cycles after channel %d started clearing" %
                                 (other, group, other - cycle, channel))

    # -------------------------------------------------------------------------
    # run
    # -------------------------------------------------------------------------
    @staticmethod
    def uses_generators(items):
        return any(kind == "W" and (addr & WINDOW_MASK) == 0 and data & 0xF
                   for _, _, kind, addr, data in items)

    def generator_events(self, items):
        """Events of the rate generators from the model, as source 4 + g. A
        write of ASRC_CTRL acts at the count of its acknowledge cycle, and
        a generator it disables still sends an event at that count."""
        released = [cycle for cycle, _, kind, _, _ in items if kind == "R"]
        if len(released) != 1:
            self.problem("the trace gives %d cycles for the converter's reset release" % len(released))
            return []
        base = released[0]
        timing = asrc_model.Unit()
        counts = []
        for trace_cycle, _, kind, addr, data in items:
            cycle = trace_cycle - base
            offset = addr & WINDOW_MASK
            if kind != "W" or not (offset == 0x000 or 0x010 <= offset < 0x020):
                continue
            counts += timing.generator_events(cycle if offset == 0x000 else cycle - 1)
            started = data & 0xF & ~timing.cfg.gen_en if offset == 0x000 else 0
            timing.write(offset, data)
            if started:
                for generator in range(4):
                    if started >> generator & 1 and timing.gen_period[generator] < GEN_MIN_PERIOD:
                        self.problem("generator %d starts with period %#x, below 1,024 cycles"
                                     % (generator, timing.gen_period[generator]))
                timing.start_generators(cycle)
        counts += timing.generator_events(items[-1][0] - base)
        self.generated = len(counts)
        return [(count + base, ORDER["E"], "E", source, count) for count, source in counts]

    def run(self, items):
        if self.uses_generators(items):
            items = sorted(items + self.generator_events(items), key=lambda item: (item[0], item[1]))
        self.check_clearing(items)
        index = 0
        while index < len(items):
            cycle = items[index][0]
            stamps = {}
            while index < len(items) and items[index][0] == cycle:
                _, _, kind, field, value = items[index]
                if kind == "W":
                    self.note_reset(cycle, field & WINDOW_MASK, value)
                    self.unit.write(field & WINDOW_MASK, value)
                elif kind == "I":
                    self.take_input(cycle, field, value)
                elif kind == "O":
                    self.give_output(cycle, field, value)
                elif kind == "E":
                    stamps[field] = value
                index += 1
            if stamps:
                self.events_of_cycle(cycle, stamps)

    def note_reset(self, cycle, offset, value):
        """A write that stops a running channel, with the samples it held
        for its group's next frames."""
        if offset < 0x100 or offset & 0x1F:
            return
        ch = self.unit.channels[(offset - 0x100) >> 5]
        if ch.active and not (value & 1 and not value & 2) and ch.events_out:
            self.resets.append((cycle, ch.index, ch.out_fifo.count))

    def events_of_cycle(self, cycle, stamps):
        """Events of one cycle by source, ports 0 to 3 and generators 4 to 7."""
        for ch in self.unit.channels:
            if not ch.active:
                continue
            if ch.in_src in stamps:
                self.events[ch.index][0] += 1
                if ch.in_fifo.count == 0:
                    self.underflows[ch.index] += 1
            if ch.out_src in stamps:
                self.events[ch.index][1] += 1
                if ch.out_fifo.full():
                    self.problem("cycle %d: channel %d output FIFO full at an output event" % (cycle, ch.index))
        self.unit.port_events(stamps)

    def take_input(self, cycle, group, sample):
        channel = GROUP_SIZE * group + self.in_position[group]
        self.in_position[group] = (self.in_position[group] + 1) % GROUP_SIZE
        ch = self.unit.channels[channel]
        if not ch.active:
            return
        if ch.in_fifo.full():
            self.problem("cycle %d: channel %d took a sample with a full input FIFO" % (cycle, channel))
            return
        ch.in_fifo.push(*sample)

    def give_output(self, cycle, group, sample):
        """One output sample, decided in the cycle it is taken: a channel
        that is not active then gives zero, also inside a frame already on
        offer."""
        position = len(self.out_frame[group])
        ch = self.unit.channels[GROUP_SIZE * group + position]
        frame = self.frames[group]
        if not ch.active:
            want = (0, 0)
            self.zeroed[ch.index] += 1
        elif ch.out_fifo.count == 0:
            self.problem("cycle %d: group %d frame %d taken before the model's channel %d had a sample" %
                         (cycle, group, frame, ch.index))
            want = (0, 0)
        else:
            word, bad, slot = ch.out_fifo.pop()
            if bad:
                ch.parity_error(asrc_model.SYND_OUT_FIFO, slot)
                word = 0
            want = (word, asrc_model.parity(word))
            if word:
                self.sound[ch.index] += 1
                if self.first_sound[ch.index] is None:
                    self.first_sound[ch.index] = frame
        self.out_frame[group].append(want)
        if want != tuple(sample):
            self.mismatches += 1
            if self.mismatches <= MAX_REPORTS:
                print("asrc_replay: group %d frame %d channel %d (cycle %d): model %08x/%d, converter %08x/%d"
                      % (group, frame, ch.index, cycle, want[0], want[1], sample[0], sample[1]))
        if position + 1 < GROUP_SIZE:
            return
        self.expected.append((group, frame, [word for word, _ in self.out_frame[group]]))
        self.out_frame[group] = []
        self.frames[group] += 1

    # -------------------------------------------------------------------------
    # report
    # -------------------------------------------------------------------------
    def report(self):
        for ch in self.unit.channels:
            inputs, outputs = self.events[ch.index]
            if not inputs and not outputs:
                continue
            print("asrc_replay: channel %2d: %d input and %d output events, %d empty pops, state %s, form %d, "
                  "%d unlocks, %d samples with sound from frame %s"
                  % (ch.index, inputs, outputs, self.underflows[ch.index], asrc_model.STATE_NAMES[ch.state],
                     ch.form, ch.unlocks, self.sound[ch.index], self.first_sound[ch.index]))
        for group in range(asrc_model.GROUPS):
            if self.out_frame[group]:
                print("asrc_replay: group %d: %d samples of an unfinished frame left out"
                      % (group, len(self.out_frame[group])))
        for ch in self.unit.channels:
            if self.zeroed[ch.index] and (self.events[ch.index][0] or self.events[ch.index][1]):
                print("asrc_replay: channel %2d: %d output positions given zero while not active"
                      % (ch.index, self.zeroed[ch.index]))
        for cycle, channel, held in self.resets:
            print("asrc_replay: channel %d stopped at cycle %d holding %d samples for its group"
                  % (channel, cycle, held))
        for text in self.problems[:MAX_REPORTS]:
            print("asrc_replay: layout: " + text)
        if len(self.problems) > MAX_REPORTS:
            print("asrc_replay: %d more layout cases" % (len(self.problems) - MAX_REPORTS))
        print("asrc_replay: %d frames compared, %d samples differ"
              % (sum(self.frames), self.mismatches))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("trace")
    parser.add_argument("expected")
    args = parser.parse_args()

    items = Replay.read(args.trace)
    replay = Replay()
    replay.run(items)
    if not any(held for _, _, held in replay.resets):
        replay.problem("no channel was stopped while it held a sample for its group")
    if replay.generated:
        print("asrc_replay: %d generator events" % replay.generated)
    with open(args.expected, "w") as handle:
        for group, frame, words in replay.expected:
            handle.write("%d %d %s\n" % (group, frame, " ".join("%08x" % word for word in words)))
    replay.report()
    if not sum(replay.frames):
        print("asrc_replay: the trace holds no output frame")
        return 1
    return 1 if replay.mismatches or replay.problems else 0


if __name__ == "__main__":
    sys.exit(main())
