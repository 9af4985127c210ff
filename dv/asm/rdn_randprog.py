#!/usr/bin/env python3
# =============================================================================
# rdn_randprog.py : constrained-random test programs
# =============================================================================
"""Writes one random program for tb_top from a seed.

Every bundle is legal unless it is one of the deliberate faults, which set
r25 to the resume address first. Data accesses stay inside a window that
is cleared with 64-bit stores before use.
"""

import argparse
import random

DATA_BASE = 0x8000
DATA_BYTES = 0x1000
CIRC_BASE = 0x9000
CIRC_BYTES = 64
BREV_BASE = 0x9100
BREV_STEP = 32

DATA_REGS = list(range(1, 16))
# r17 and r18 drive the loop-end branches of the extended mode
SCRATCH = [16, 17, 18, 19]
SCRATCH_EXTENDED = [16, 19]
LOOP_COUNTER = 17
LOOP_FLAG = 18
MMIO_CTRL = 0x40000000

ALU_RR = ["add", "sub", "adds", "subs", "and", "or", "xor", "andn", "sll", "srl", "sra", "slls",
          "min", "max", "minu", "maxu", "slt", "sltu", "seq", "sne"]
ALU_R = ["abs", "negs", "cls"]
ALU_I = ["addi", "andi", "ori", "xori", "slti", "sltiu"]
SHIFT_I = ["slli", "srli", "srai", "sllsi"]
MUL = ["mul", "mulh", "mulhu", "mulq"]
MAC_FLAGS = ["sub", "frac", "set", "dual", "sat", "uns"]
DIV = ["div", "divu", "rem", "remu"]
BRANCH = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
LOADS = {"ldb": 1, "ldbu": 1, "ldh": 2, "ldhu": 2, "ldw": 4, "ldd": 8}
STORES = {"stb": 1, "sth": 2, "stw": 4, "std": 8}


class Generator:
    def __init__(self, seed, bundles, divides, extended):
        self.rng = random.Random(seed)
        self.target = bundles
        self.divides = divides
        self.extended = extended
        self.scratch = SCRATCH_EXTENDED if extended else SCRATCH
        self.lines = []
        self.labels = 0

    # -------------------------------------------------------------------------
    # helpers
    # -------------------------------------------------------------------------
    def label(self, stem):
        self.labels += 1
        return "%s_%d" % (stem, self.labels)

    def emit(self, text):
        self.lines.append(text)

    def reg(self):
        return self.rng.choice(DATA_REGS)

    def value(self):
        kind = self.rng.random()
        if kind < 0.2:
            return self.rng.choice([0, 1, -1, 0x7FFFFFFF, -0x80000000, 0x8000, 0xFFFF])
        if kind < 0.5:
            return self.rng.randint(-40000, 40000)
        return self.rng.randint(-0x80000000, 0x7FFFFFFF)

    # -------------------------------------------------------------------------
    # syllables; each returns (class, text, written registers)
    # -------------------------------------------------------------------------
    def alu_syllable(self):
        rd = self.reg()
        choice = self.rng.random()
        if choice < 0.35:
            op = self.rng.choice(ALU_RR)
            text = "%s r%d, r%d, r%d" % (op, rd, self.reg(), self.reg())
        elif choice < 0.45:
            text = "%s r%d, r%d" % (self.rng.choice(ALU_R), rd, self.reg())
        elif choice < 0.6:
            op = self.rng.choice(ALU_I)
            if op in ("addi", "slti", "sltiu"):
                imm = self.rng.randint(-32768, 32767)
            else:
                imm = self.rng.randint(0, 0xFFFF)
            text = "%s r%d, r%d, %d" % (op, rd, self.reg(), imm)
        elif choice < 0.68:
            text = "%s r%d, r%d, %d" % (self.rng.choice(SHIFT_I), rd, self.reg(), self.rng.randint(0, 31))
        elif choice < 0.75:
            text = "lui r%d, 0x%X" % (rd, self.rng.randint(0, 0xFFFF))
        elif choice < 0.85:
            text = "%s r%d, r%d, r%d" % (self.rng.choice(MUL), rd, self.reg(), self.reg())
        else:
            return self.acc_syllable()
        return "alu", text, {"r%d" % rd}

    def acc_syllable(self):
        acc = self.rng.randint(0, 7)
        choice = self.rng.random()
        if choice < 0.6:
            flags = [flag for flag in MAC_FLAGS if self.rng.random() < 0.25]
            name = "mac" + "".join("." + flag for flag in flags)
            return "alu", "%s a%d, r%d, r%d" % (name, acc, self.reg(), self.reg()), {"a%d" % acc}
        if choice < 0.75:
            rd = self.reg()
            flags = "".join(flag for flag in (".rnd", ".sat") if self.rng.random() < 0.5)
            return "alu", "aext%s r%d, a%d, %d" % (flags, rd, acc, self.rng.randint(0, 63)), {"r%d" % rd}
        if choice < 0.85:
            rd = self.reg()
            op = self.rng.choice(["amovlo", "amovhi", "amovg"])
            return "alu", "%s r%d, a%d" % (op, rd, acc), {"r%d" % rd}
        op = self.rng.choice(["aclr", "asetlo", "asethi", "asetg"])
        if op == "aclr":
            return "alu", "aclr a%d" % acc, {"a%d" % acc}
        return "alu", "%s a%d, r%d" % (op, acc, self.reg()), {"a%d" % acc}

    def ls_syllable(self, straight):
        choice = self.rng.random()
        if choice < 0.55:
            loads = self.rng.random() < 0.6
            table = LOADS if loads else STORES
            name = self.rng.choice(list(table))
            size = table[name]
            reg = self.reg()
            if size == 8:
                reg = self.rng.choice([2, 4, 6, 8, 10, 12, 14])
            base = self.rng.randint(0, 3)
            offset = self.rng.randrange(0, 1024, size)
            writes = set()
            if loads:
                writes = {"r%d" % reg, "r%d" % (reg + 1)} if size == 8 else {"r%d" % reg}
            return "ls", "%s r%d, [p%d+%d]" % (name, reg, base, offset), writes
        if choice < 0.75:
            preg = self.rng.choice([4, 5])
            loads = self.rng.random() < 0.5
            name = "ldw" if loads else "stw"
            reg = self.reg()
            writes = {"p%d" % preg} | ({"r%d" % reg} if loads else set())
            return "ls", "%s r%d, [p%d] circ" % (name, reg, preg), writes
        if choice < (0.8 if self.extended else 0.85):
            reg = self.reg()
            # bytes only: after a whole sweep the reversed carry reaches bit 0
            name = self.rng.choice(["ldb", "ldbu", "stb"])
            writes = {"p6"} | ({"r%d" % reg} if name != "stb" else set())
            return "ls", "%s r%d, [p6] brev" % (name, reg), writes
        if self.extended and choice < 0.88:
            reg = self.reg()
            return "mmio", "ldw r%d, [p7+%d]" % (reg, self.rng.choice([0, 4, 8])), {"r%d" % reg}
        reg = self.reg()
        return "ls", "movra r%d, %s" % (reg, self.rng.choice(["p0", "m4", "b5", "l4", "p6"])), {"r%d" % reg}

    def bundle(self, straight=True, allow_ctrl=True):
        syllables = []
        written = set()
        alu = ls = 0
        for _ in range(self.rng.randint(1, 4)):
            if self.rng.random() < 0.55 and alu < 2:
                kind, text, writes = self.alu_syllable()
            elif ls < 2:
                kind, text, writes = self.ls_syllable(straight)
                if kind == "mmio":
                    if "mmio" in written:
                        continue
                    writes = writes | {"mmio"}
                    kind = "ls"
            else:
                continue
            if writes & written:
                continue
            written |= writes
            syllables.append(text)
            if kind == "alu":
                alu += 1
            else:
                ls += 1
        if allow_ctrl and ls < 2 and self.rng.random() < 0.15:
            choice = self.rng.random()
            if choice < 0.4:
                rd = self.rng.choice(self.scratch)
                if "r%d" % rd not in written:
                    syllables.append("mfsr r%d, %s" % (rd, self.rng.choice(["status", "bundles", "macs",
                                                                           "lc0", "lc1", "id", "badaddr"])))
            elif choice < 0.6 and self.divides:
                rd = self.reg()
                if "r%d" % rd not in written:
                    op = self.rng.choice(DIV + ["sqrt"])
                    if op == "sqrt":
                        syllables.append("sqrt r%d, r%d" % (rd, self.reg()))
                    else:
                        syllables.append("%s r%d, r%d, r%d" % (op, rd, self.reg(), self.reg()))
            elif choice < 0.8:
                syllables.append("mtsr badaddr, r%d" % self.reg())
            else:
                syllables.append("nop")
        if not syllables:
            syllables.append("nop")
        self.rng.shuffle(syllables)
        self.emit("    " + " || ".join(syllables))
        return 1

    # -------------------------------------------------------------------------
    # structures
    # -------------------------------------------------------------------------
    def forward_branch(self):
        skip = self.label("skip")
        self.emit("    %s r%d, r%d, %s" % (self.rng.choice(BRANCH), self.reg(), self.reg(), skip))
        count = 1
        for _ in range(self.rng.randint(1, 3)):
            count += self.bundle(straight=False)
        self.emit("%s:" % skip)
        return count

    def zero_overhead_loop(self, number=0, depth=0):
        end = self.label("loop_end")
        start = self.label("loop_start")
        self.emit("    loop %d, %d, %s" % (number, self.rng.randint(1, 5), end))
        if self.extended:
            self.emit("%s:" % start)
        count = 1
        length = self.rng.randint(1, 4)
        nested = depth == 0 and number == 1 and self.rng.random() < 0.6
        if nested:
            length = max(length, 2)
        for position in range(length):
            if nested and position == 0:
                count += self.zero_overhead_loop(0, depth + 1)
            elif position == length - 1 and not nested and self.extended and self.rng.random() < 0.3:
                # taken on two passes in four, so the loop still ends; an
                # outer loop gets none, as its passes would all see one phase
                self.emit("    addi r%d, r%d, 1 || andi r%d, r%d, 2 || bne r%d, r0, %s" % (
                    LOOP_COUNTER, LOOP_COUNTER, LOOP_FLAG, LOOP_COUNTER, LOOP_FLAG, start))
                count += 1
            elif self.rng.random() < 0.3 and position < length - 1:
                inside = self.label("in")
                self.emit("    addi r%d, r%d, 1 || %s r%d, r%d, %s" % (
                    SCRATCH[0], SCRATCH[0], self.rng.choice(BRANCH), self.reg(), SCRATCH[0], inside))
                self.emit("%s:" % inside)
                count += 1
            else:
                count += self.bundle(straight=False)
        self.emit("%s:" % end)
        return count

    def fault(self):
        resume = self.label("resume")
        self.emit("    li r25, %s" % resume)
        choice = self.rng.random()
        if choice < 0.3:
            self.emit("    trap 0x%X" % self.rng.randint(0, 0xFEF))
        elif choice < 0.5:
            self.emit("    ldw r%d, [p0+%d]" % (self.reg(), self.rng.choice([1, 2, 3])))
        elif choice < 0.7:
            self.emit("    .syl 0x%08X" % (self.rng.choice([0x0C, 0x0D, 0x13, 0x1F]) << 26))
        elif choice < 0.85:
            self.emit("    add r1, r2, r3 || add r1, r4, r5")
        elif self.extended:
            self.emit("    ldh r%d, [p7]" % self.reg())
        else:
            self.emit("    ldw r%d, [p7]" % self.reg())
        self.emit("%s:" % resume)
        return 3

    # -------------------------------------------------------------------------
    # program
    # -------------------------------------------------------------------------
    def program(self, seed):
        self.emit("// " + "=" * 77)
        name = "rand_div" if self.divides else "rand"
        name = name.replace("rand", "rand_ext") if self.extended else name
        self.emit("// %s_%d.s : random program, seed %d" % (name, seed, seed))
        self.emit("// " + "=" * 77)
        self.emit("// Generated by dv/asm/rdn_randprog.py.")
        self.emit('.include "rdn_test.inc"')
        self.emit(".org 0")
        self.emit("    li r1, handler")
        self.emit("    mtsr evec, r1")
        self.emit("    li r26, 0x%X" % DATA_BASE)
        self.emit("    li r27, 0x%X" % (CIRC_BASE + 0x200 - DATA_BASE))
        self.emit("    call clear_dmem")

        # address registers
        for index in range(4):
            self.emit("    li r1, 0x%X" % (DATA_BASE + index * 0x400))
            self.emit("    movar p%d, r1" % index)
        for preg, step in ((4, 4), (5, -8)):
            self.emit("    li r1, 0x%X" % CIRC_BASE)
            self.emit("    movar b%d, r1 || movar p%d, r1" % (preg, preg))
            self.emit("    addi r2, r0, %d || addi r3, r0, %d" % (CIRC_BYTES, step))
            self.emit("    movar l%d, r2 || movar m%d, r3" % (preg, preg))
        self.emit("    li r1, 0x%X" % BREV_BASE)
        self.emit("    addi r2, r0, %d" % BREV_STEP)
        self.emit("    movar p6, r1 || movar m6, r2")
        self.emit("    li r1, 0x%X" % (MMIO_CTRL if self.extended else 0x50000000))
        self.emit("    movar p7, r1")
        for reg in DATA_REGS:
            self.emit("    li r%d, 0x%X" % (reg, self.value() & 0xFFFFFFFF))
        self.emit("    ei")

        count = 0
        while count < self.target:
            choice = self.rng.random()
            if choice < 0.08:
                count += self.forward_branch()
            elif choice < 0.13:
                count += self.zero_overhead_loop(self.rng.randint(0, 1))
            elif choice < 0.16:
                count += self.fault()
            else:
                count += self.bundle()
        self.emit("    trap TEST_PASS")
        self.emit('.include "rdn_handler.inc"')
        return "\n".join(self.lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="random Redondo-DSP test program")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bundles", type=int, default=400)
    parser.add_argument("--divides", action="store_true", help="include divide and square root")
    parser.add_argument("--extended", action="store_true",
                        help="add register-space reads and branches back from a loop end")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    text = Generator(args.seed, args.bundles, args.divides, args.extended).program(args.seed)
    with open(args.output, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
