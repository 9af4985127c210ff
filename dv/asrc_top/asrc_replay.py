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

The converter processes an event within LATENCY cycles of its arrival. The
replay runs an event in its arrival cycle, after the samples taken in
earlier cycles. That gives the converter's result whenever an input event
finds its FIFO holding a sample taken before the event, or no sample taken
until LATENCY cycles after it.

One other case can't be laid out away. A channel that leaves reset while
the rest of its group runs finds its FIFO empty at its first input event,
and its first sample comes when the other channels have popped theirs for
that event. Whether the channel pops it or underflows depends on the order
in which the converter serves the channels, which the specification leaves
open. Such a pop is replayed both ways, and the run passes when one of them
matches every frame. It is reported with the way that matched.

An event, sample or frame near a channel control write also depends on
timing the specification leaves open. It is reported and fails the run,
because the test is laid out to avoid it.

Rate generator events do not appear at the converter's ports. The model
makes them from the GEN_PERIOD and GEN_EN writes, and the replay takes them
to reach the channel queues the same number of cycles after their timestamp
as the port events do. The specification
does not give the cycle at which an enabled generator reads the cycle
count, so the replay tries the count of the write's acknowledge cycle and a
few cycles around it, and the run passes when one of them matches every
frame. The log names the one that matched.

Exit status: 0 when every frame matched, 1 on a mismatch, an undecided case
or a trace the replay can't read."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "asrc"))
import asrc_model  # noqa: E402

LATENCY = 1000          # specification, section Latency
GEN_MIN_PERIOD = 1024 << 8
GEN_SHIFTS = (1, 2, 0, 3, -1, 4, 5, -2)
M32 = (1 << 32) - 1
CTRL_MARGIN = 2         # cycles around a CH_CTRL write
CLEAR_MARGIN = 80       # cycles after a channel starts, its 64-cycle clearing
WINDOW_MASK = 0xFFF
GROUP_SIZE = 4
MAX_REPORTS = 12


class Replay:
    def __init__(self, choices, shift=0):
        self.choices = choices
        self.shift = shift
        self.generated = 0
        self.undecided = []
        self.early = [0] * asrc_model.CHANNELS
        self.inputs_seen = [0] * asrc_model.CHANNELS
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
                        items.append((int(fields[1]), 0, kind, int(fields[2]), int(fields[3], 16)))
                    elif kind == "W" and len(fields) == 4:
                        items.append((int(fields[1]), 1, kind, int(fields[2], 16), int(fields[3], 16)))
                    elif kind == "I" and len(fields) == 5:
                        items.append((int(fields[1]), 2, kind, int(fields[2]),
                                      (int(fields[3], 16), int(fields[4]))))
                    elif kind == "O" and len(fields) == 5:
                        items.append((int(fields[1]), 3, kind, int(fields[2]),
                                      (int(fields[3], 16), int(fields[4]))))
                    else:
                        raise ValueError
                except ValueError:
                    raise SystemExit("%s:%d: unreadable trace line: %s" % (path, number, line.strip()))
        # in one cycle: events, writes, samples taken, frames given
        items.sort(key=lambda item: (item[0], item[1]))
        return items

    # -------------------------------------------------------------------------
    # undecided cases
    # -------------------------------------------------------------------------
    def check_timing(self, items):
        """Flags events and samples that meet a channel control write."""
        writes = [(cycle, addr & WINDOW_MASK, data) for cycle, _, kind, addr, data in items
                  if kind == "W" and (addr & WINDOW_MASK) >= 0x100 and (addr & 0x1F) == 0]
        ports = {}
        for cycle, offset, data in writes:
            channel = (offset - 0x100) >> 5
            ports.setdefault(channel, set()).update({(data >> 4) & 7, (data >> 8) & 7})
        for cycle, offset, data in writes:
            channel = (offset - 0x100) >> 5
            group, position = divmod(channel, GROUP_SIZE)
            for other, _, kind, field, _ in items:
                if abs(other - cycle) > CLEAR_MARGIN:
                    continue
                if kind == "E" and field in ports[channel] and abs(other - cycle) <= CTRL_MARGIN:
                    self.problem("cycle %d: port %d event %d cycles from a CH_CTRL write of channel %d" %
                                 (other, field, other - cycle, channel))
                if kind == "I" and field == group and -CTRL_MARGIN <= other - cycle <= CLEAR_MARGIN:
                    self.problem("cycle %d: group %d sample %d cycles after a CH_CTRL write of channel %d" %
                                 (other, group, other - cycle, channel))
                if kind == "O" and field == group and abs(other - cycle) <= GROUP_SIZE + CTRL_MARGIN:
                    self.problem("cycle %d: group %d frame %d cycles from a CH_CTRL write of channel %d" %
                                 (other, group, other - cycle, channel))

    def check_underflow(self, ch, cycle, pending):
        """An input event on an empty FIFO with a sample on its way: the
        pop follows the choice made for it, and the sample is pushed early
        when it is popped."""
        index = self.early[ch.index]
        if index >= len(pending[ch.index]):
            return
        taken, word, par = pending[ch.index][index]
        if not cycle <= taken <= cycle + LATENCY:
            return
        key = (ch.index, self.inputs_seen[ch.index])
        pops = self.choices.get(key, False)
        self.undecided.append((key, cycle, taken - cycle, pops))
        if pops:
            ch.in_fifo.push(word, par)
            self.early[ch.index] += 1

    # -------------------------------------------------------------------------
    # run
    # -------------------------------------------------------------------------
    @staticmethod
    def uses_generators(items):
        return any(kind == "W" and (addr & WINDOW_MASK) == 0 and data & 0xF
                   for _, _, kind, addr, data in items)

    def generator_events(self, items):
        """Events of the rate generators from the model, as source 4 + g,
        with an enable or disable taking effect at the count self.shift
        cycles after the write's acknowledge."""
        delays = sorted({(cycle - stamp) & M32 for cycle, _, kind, _, stamp in items if kind == "E"})
        if not delays:
            self.problem("no port event to relate the cycle count to the trace")
            return []
        if len(delays) > 1:
            self.problem("port events reach the converter %s cycles after their timestamps" % delays)
        delay = delays[0]
        timing = asrc_model.Unit()
        counts = []
        for cycle, _, kind, addr, data in items:
            offset = addr & WINDOW_MASK
            if kind != "W" or not (offset == 0x000 or 0x010 <= offset < 0x020):
                continue
            count = cycle + self.shift - delay
            counts += timing.generator_events(count - 1)
            started = data & 0xF & ~timing.cfg.gen_en if offset == 0x000 else 0
            timing.write(offset, data)
            if started:
                for generator in range(4):
                    if started >> generator & 1 and timing.gen_period[generator] < GEN_MIN_PERIOD:
                        self.problem("generator %d starts with period %#x, below 1,024 cycles"
                                     % (generator, timing.gen_period[generator]))
                timing.start_generators(count)
        counts += timing.generator_events(items[-1][0] - delay)
        self.generated = len(counts)
        return [(count + delay, 0, "E", source, count) for count, source in counts]

    def run(self, items):
        if self.uses_generators(items):
            items = sorted(items + self.generator_events(items), key=lambda item: (item[0], item[1]))
        self.check_timing(items)

        # samples still to come, for the underflow check
        pending = [[] for _ in range(asrc_model.CHANNELS)]
        positions = [0] * asrc_model.GROUPS
        for cycle, _, kind, group, value in items:
            if kind == "I":
                pending[GROUP_SIZE * group + positions[group]].append((cycle,) + value)
                positions[group] = (positions[group] + 1) % GROUP_SIZE

        index = 0
        while index < len(items):
            cycle = items[index][0]
            stamps = {}
            while index < len(items) and items[index][0] == cycle and items[index][2] == "E":
                stamps[items[index][3]] = items[index][4]
                index += 1
            if stamps:
                self.events_of_cycle(cycle, stamps, pending)
            while index < len(items) and items[index][0] == cycle:
                _, _, kind, field, value = items[index]
                if kind == "W":
                    self.unit.write(field & WINDOW_MASK, value)
                elif kind == "I":
                    self.take_input(cycle, field, value, pending)
                elif kind == "O":
                    self.give_output(cycle, field, value)
                index += 1

    def events_of_cycle(self, cycle, stamps, pending):
        """Events of one cycle by source, ports 0 to 3 and generators 4 to 7."""
        for ch in self.unit.channels:
            if not ch.active:
                continue
            if ch.in_src in stamps:
                self.events[ch.index][0] += 1
                if ch.in_fifo.count == 0:
                    self.check_underflow(ch, cycle, pending)
                if ch.in_fifo.count == 0:
                    self.underflows[ch.index] += 1
                self.inputs_seen[ch.index] += 1
            if ch.out_src in stamps:
                self.events[ch.index][1] += 1
                if ch.out_fifo.full():
                    self.problem("cycle %d: channel %d output FIFO full at an output event" % (cycle, ch.index))
        self.unit.port_events(stamps)

    def take_input(self, cycle, group, sample, pending):
        channel = GROUP_SIZE * group + self.in_position[group]
        self.in_position[group] = (self.in_position[group] + 1) % GROUP_SIZE
        pending[channel].pop(0)
        ch = self.unit.channels[channel]
        if self.early[channel]:
            self.early[channel] -= 1
            return
        if not ch.active:
            return
        if ch.in_fifo.full():
            self.problem("cycle %d: channel %d took a sample with a full input FIFO" % (cycle, channel))
            return
        ch.in_fifo.push(*sample)

    def give_output(self, cycle, group, sample):
        self.out_frame[group].append(sample)
        if len(self.out_frame[group]) < GROUP_SIZE:
            return
        seen = self.out_frame[group]
        self.out_frame[group] = []
        frame = self.frames[group]
        self.frames[group] += 1
        words = []
        for position in range(GROUP_SIZE):
            ch = self.unit.channels[GROUP_SIZE * group + position]
            if not ch.active:
                words.append((0, 0))
                continue
            if ch.out_fifo.count == 0:
                self.problem("cycle %d: group %d frame %d taken before the model's channel %d had a sample" %
                             (cycle, group, frame, ch.index))
                words.append((0, 0))
                continue
            word, bad, slot = ch.out_fifo.pop()
            if bad:
                ch.parity_error(asrc_model.SYND_OUT_FIFO, slot)
                word = 0
            words.append((word, asrc_model.parity(word)))
            if word:
                self.sound[ch.index] += 1
                if self.first_sound[ch.index] is None:
                    self.first_sound[ch.index] = frame
        self.expected.append((group, frame, [word for word, _ in words]))
        for position, ((want, want_par), (got, got_par)) in enumerate(zip(words, seen)):
            if want != got or want_par != got_par:
                self.mismatches += 1
                if self.mismatches <= MAX_REPORTS:
                    print("asrc_replay: group %d frame %d channel %d (cycle %d): model %08x/%d, converter %08x/%d"
                          % (group, frame, GROUP_SIZE * group + position, cycle, want, want_par, got, got_par))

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
        for (channel, event), cycle, later, pops in self.undecided:
            print("asrc_replay: channel %d input event %d (cycle %d) found its FIFO empty with a sample taken "
                  "%d cycles later; replayed as %s" % (channel, event, cycle, later,
                                                     "popping it" if pops else "an underflow"))
        for text in self.problems[:MAX_REPORTS]:
            print("asrc_replay: undecided: " + text)
        if len(self.problems) > MAX_REPORTS:
            print("asrc_replay: %d more undecided cases" % (len(self.problems) - MAX_REPORTS))
        print("asrc_replay: %d frames compared, %d samples differ"
              % (sum(self.frames), self.mismatches))


def run_quietly(replay, items, quiet):
    if not quiet:
        replay.run(items)
        return
    with open(os.devnull, "w") as sink:
        stdout, sys.stdout = sys.stdout, sink
        try:
            replay.run(items)
        finally:
            sys.stdout = stdout


def attempt(items, shift, quiet=False):
    """One replay, and again with each undecided pop the other way, alone
    and then all together, while frames differ."""
    replay = Replay({}, shift)
    run_quietly(replay, items, quiet)
    if replay.mismatches and replay.undecided:
        keys = [key for key, _, _, _ in replay.undecided][:MAX_REPORTS]
        tries = [{key: True} for key in keys] + ([{key: True for key in keys}] if len(keys) > 1 else [])
        for choices in tries:
            other = Replay(choices, shift)
            run_quietly(other, items, True)
            if not other.mismatches:
                print("asrc_replay: %d samples differ with the undecided pops as underflows, none with %s"
                      % (replay.mismatches, ", ".join("channel %d event %d popping" % key for key in choices)))
                return other
    return replay


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("trace")
    parser.add_argument("expected")
    args = parser.parse_args()

    items = Replay.read(args.trace)
    if not Replay.uses_generators(items):
        replay = attempt(items, 0)
    else:
        tries = []
        for shift in GEN_SHIFTS:
            replay = attempt(items, shift, quiet=True)
            tries.append("%d: %d" % (shift, replay.mismatches))
            if not replay.mismatches:
                break
        print("asrc_replay: generator events with the enable reading the count a number of cycles after the "
              "write's acknowledge, samples differing: " + ", ".join(tries))
        if replay.mismatches:
            replay = attempt(items, GEN_SHIFTS[0])
        else:
            print("asrc_replay: %d generator events, the enable reading the count %d cycles after the "
                  "acknowledge" % (replay.generated, replay.shift))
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
