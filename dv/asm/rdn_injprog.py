#!/usr/bin/env python3
# =============================================================================
# rdn_injprog.py : random programs for the error injection campaign
# =============================================================================
"""Writes one error injection program for tb_top from a seed.

The program calls eight straight-line functions in a fixed order, pass
after pass, with a mark before each call that lets the testbench inject a
random error. Four functions stay in L1. The other four share their L1
sets, two ways, so the two called next are never in L1 and read their L2
copies. Every function
loads its own DMEM words and writes its own words in part. A table in the
code image lists the targets of each kind with the function that reads
them.
"""

import argparse
import random

from rdn_randprog import Generator

MAIN_BASE = 0x0000
HANDLER_BASE = 0x0600
TABLE_BASE = 0x7C00
TABLE_MAGIC = 0x5441424C
# L1 sets 32 to 61: resident; L1 sets 64 to 70: shared by the four others
RESIDENT_BASES = [0x0800, 0x0A00, 0x0C00, 0x0E00]
THRASH_BASES = [0x1000, 0x3000, 0x5000, 0x7000]
LOAD_BASE = 0x10000
STORE_BASE = 0x10400
LOAD_WORDS = 6
STORE_WORDS = 2
SYLLABLES = 28

LOADS = [("ldw", 4), ("ldd", 8), ("ldh", 2), ("ldbu", 1), ("ldw", 4)]
PARTIAL_STORES = [("stb", 1), ("sth", 2), ("stw", 4)]


class InjectionProgram:
    def __init__(self, seed, passes):
        self.seed = seed
        self.rng = random.Random(seed)
        self.random_code = Generator(seed, 0, False, False)
        self.random_code.rng = self.rng
        self.passes = passes
        self.lines = []
        self.targets = {"packet": [], "line": [], "load": [], "store": []}

    def emit(self, text):
        self.lines.append(text)

    # -------------------------------------------------------------------------
    # function bodies
    # -------------------------------------------------------------------------
    def access_syllable(self, item, used):
        kind, word = item
        if kind == "load":
            name, size = self.rng.choice(LOADS)
            offset = word + self.rng.randrange(0, 8, size) - LOAD_BASE
            if size == 8:
                choices = [reg for reg in range(2, 15, 2) if reg not in used and reg + 1 not in used]
                if not choices:
                    return None
                reg = self.rng.choice(choices)
                used.update({reg, reg + 1})
            else:
                choices = [reg for reg in range(1, 16) if reg not in used]
                if not choices:
                    return None
                reg = self.rng.choice(choices)
                used.add(reg)
            return "%s r%d, [p0+%d]" % (name, reg, offset)
        name, size = self.rng.choice(PARTIAL_STORES)
        offset = word + self.rng.randrange(0, 8, size) - STORE_BASE
        return "%s r%d, [p1+%d]" % (name, self.rng.randint(1, 15), offset)

    def alu_syllable(self, used):
        for _ in range(8):
            _, text, writes = self.random_code.alu_syllable()
            registers = {int(name[1:]) for name in writes if name.startswith("r")}
            accumulators = {name for name in writes if name.startswith("a")}
            if registers & used or accumulators & used:
                continue
            used.update(registers)
            used.update(accumulators)
            return text
        return None

    def function(self, index, base, loads, stores):
        # every word of the function is accessed once a call, in random order
        accesses = [("load", word) for word in loads] + [("store", word) for word in stores]
        self.rng.shuffle(accesses)
        self.emit(".org 0x%X" % base)
        self.emit("function_%d:" % index)
        syllables = 0
        while syllables < SYLLABLES - 1 or accesses:
            used = set()
            bundle = []
            if accesses and self.rng.random() < 0.6:
                count = 2 if accesses[0][0] == "load" and len(accesses) > 1 and \
                    accesses[1][0] == "load" and self.rng.random() < 0.4 else 1
                for _ in range(count):
                    text = self.access_syllable(accesses.pop(0), used)
                    if text:
                        bundle.append(text)
            for _ in range(self.rng.randint(0 if bundle else 1, 2)):
                text = self.alu_syllable(used)
                if text:
                    bundle.append(text)
            if not bundle:
                continue
            self.rng.shuffle(bundle)
            self.emit("    " + " || ".join(bundle))
            syllables += len(bundle)
        self.emit("    jr r31")
        return base + 4 * (syllables + 1)

    # -------------------------------------------------------------------------
    # program
    # -------------------------------------------------------------------------
    def program(self, seed):
        self.emit("// " + "=" * 77)
        self.emit("// inj_%d.s : error injection program, seed %d" % (seed, seed))
        self.emit("// " + "=" * 77)
        self.emit("// Generated by dv/asm/rdn_injprog.py.")
        self.emit('.include "rdn_test.inc"')
        self.emit('.include "rdn_inject.inc"')

        # call order: resident and L1-missing functions alternate
        order = []
        for position in range(len(RESIDENT_BASES) + len(THRASH_BASES)):
            if position % 2 == 0:
                order.append(RESIDENT_BASES[position // 2])
            else:
                order.append(THRASH_BASES[position // 2])
        words = {}
        for index in range(len(order)):
            words[index] = ([LOAD_BASE + 8 * (index * LOAD_WORDS + j) for j in range(LOAD_WORDS)],
                            [STORE_BASE + 8 * (index * STORE_WORDS + j) for j in range(STORE_WORDS)])

        # set-up
        self.emit(".org 0x%X" % MAIN_BASE)
        self.emit("    li r1, inject_handler")
        self.emit("    mtsr evec, r1")
        self.emit("    li r26, 0x%X" % LOAD_BASE)
        self.emit("    li r27, 0x800")
        self.emit("    call clear_dmem")
        self.emit("    li r1, 0x%X" % LOAD_BASE)
        self.emit("    movar p0, r1 || movar p2, r1")
        self.emit("    li r1, 0x%X" % STORE_BASE)
        self.emit("    movar p1, r1")
        self.emit("    li r1, MAILBOX")
        self.emit("    movar p3, r1")
        self.emit("    addi r4, r0, 0 || addi r5, r0, 0")
        self.emit("    std r4, [p3]")
        self.emit("    li r2, 0x%X" % self.rng.getrandbits(32))
        self.emit("    li r3, 0x%X" % self.rng.getrandbits(32))
        self.emit("    li r4, 0x%X" % (self.rng.getrandbits(32) | 1))
        self.emit("    loop 0, %d, fill_end" % (len(order) * LOAD_WORDS))
        self.emit("    std r2, [p2] += 8 || mul r2, r2, r4 || add r3, r3, r2")
        self.emit("fill_end:")
        for reg in range(1, 16):
            self.emit("    li r%d, 0x%X" % (reg, self.rng.getrandbits(32)))
        self.emit("    li r18, MARK")
        self.emit("    addi r17, r0, 0 || addi r16, r0, %d" % self.passes)

        # passes
        self.emit("pass:")
        self.emit("    slli r19, r17, 16")
        self.emit("    or r19, r19, r18")
        for index in range(len(order)):
            self.emit("    ori r28, r19, 0x%X" % ((index + 1) << 8))
            self.emit("    stw r28, [p3] || stw r0, [p3+4]")
            self.emit("    call function_%d" % index)
        self.emit("    addi r17, r17, 1")
        self.emit("    bne r17, r16, pass")
        self.emit("    trap TEST_PASS")
        self.emit(".org 0x%X" % HANDLER_BASE)
        self.emit('.include "rdn_inject_handler.inc"')

        # functions and their targets
        for index, base in enumerate(order):
            loads, stores = words[index]
            end = self.function(index, base, loads, stores)
            if base in RESIDENT_BASES:
                for packet in range(base, end, 32):
                    self.targets["packet"].append(packet | index)
            else:
                for line in range(base, end, 64):
                    self.targets["line"].append(line | index)
            self.targets["load"] += [word | index for word in loads]
            self.targets["store"] += [word | index for word in stores]

        # target table, never fetched
        table = [TABLE_MAGIC, self.seed, self.passes, len(order)]
        for group in ("packet", "line", "load", "store"):
            table.append(len(self.targets[group]))
            table += self.targets[group]
        self.emit(".org 0x%X" % TABLE_BASE)
        for start in range(0, len(table), 8):
            self.emit("    .word " + ", ".join("0x%08X" % value for value in table[start:start + 8]))
        self.emit('.include "rdn_handler.inc"')
        return "\n".join(self.lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="random Redondo-DSP error injection program")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--passes", type=int, default=40)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    text = InjectionProgram(args.seed, args.passes).program(args.seed)
    with open(args.output, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
