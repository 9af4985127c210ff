#!/usr/bin/env python3
# =============================================================================
# gen_div_flush.py : divides behind WB flushes for the core testbench
# =============================================================================
# Writes dv/tests/cases/core/div_flush.s. Run gen_programs.py after it.

import math
import os

HERE = os.path.dirname(os.path.abspath(__file__))
OUTPUT = os.path.join(HERE, "..", "tests", "cases", "core", "div_flush.s")

LOOP_REGISTERS = ["lc1", "ls0", "le0", "lc0", "ls1", "le1"]
FUNCTIONS = ["div", "divu", "rem", "remu", "sqrt"]
COUNTS = [1, 0, 2, 0xFFF, 0x7FFFFFFF, 0xFFFFFFFF]
FAR_ADDRESS = 0x00FF0000
DISTANCES = 5
TRAP_FUNCTIONS = ["div", "sqrt"]
IRQ_DELAYS = 14
IRQ_FILLERS = 6
PASSES = 2
DIVIDEND = 0xFFF0BDBD
DIVISOR = 37
LOAD_BASE = 0x1000
LOAD_WORDS = 8
LOAD_FIRST = 0x13579BDF
LOAD_STEP = 0x111
RESULT_BASE = 0x2000
MASK = 0xFFFFFFFF


def signed(value):
    return value - (1 << 32) if value & 0x80000000 else value


def quotient(a, b):
    magnitude = abs(signed(a)) // abs(signed(b))
    return -magnitude if (signed(a) < 0) != (signed(b) < 0) else magnitude


def result(function, a=DIVIDEND, b=DIVISOR):
    if function == "div":
        return quotient(a, b) & MASK
    if function == "divu":
        return a // b
    if function == "rem":
        return (signed(a) - quotient(a, b) * signed(b)) & MASK
    if function == "remu":
        return a % b
    return math.isqrt(a << 32) & MASK


def divide(function, destination="r25"):
    if function == "sqrt":
        return "    sqrt %s, r2" % destination
    return "    %s %s, r2, r21" % (function, destination)


def fillers(count):
    return ["    addi r9, r9, 1"] * count


def reader():
    return [
        "    add r18, r0, r25",
        "    add r19, r19, r18 || stw r18, [p3] += 4",
    ]


def loop_write(number):
    register = LOOP_REGISTERS[number % len(LOOP_REGISTERS)]
    if number % 2:
        return ["    mfsr r8, %s" % register, "    mtsr %s, r8" % register], register, "written back"
    if register.startswith("lc"):
        value = COUNTS[(number // 2) % len(COUNTS)]
    else:
        value = FAR_ADDRESS + 16 * number
    return ["    li r8, 0x%X" % value, "    mtsr %s, r8" % register], register, "new value"


class Program:
    def __init__(self):
        self.lines = []
        self.main_results = []
        self.traps = []
        self.interrupts = 0
        self.stores = 0

    def case(self, title, body, function):
        self.lines += ["", "    # " + title] + body + [divide(function)] + reader()
        self.main_results.append(result(function))
        self.stores += 1

    def mtsr_cases(self):
        number = 0
        for distance in range(DISTANCES):
            for function in FUNCTIONS:
                write, register, how = loop_write(number)
                title = "%s %s, %s after %d" % (register.upper(), how, function.upper(), distance)
                self.case(title, write + fillers(distance), function)
                number += 1

    def mtsr_load_cases(self):
        for number, function in enumerate(FUNCTIONS):
            write, register, how = loop_write(number * 3)
            self.lines += ["", "    # %s %s, load, %s" % (register.upper(), how, function.upper())]
            self.lines += write
            self.lines += ["    ldw r5, [p2+%d]" % (4 * (number % LOAD_WORDS))]
            self.lines += [divide(function) + " || add r18, r0, r5"]
            self.lines += [
                "    add r19, r19, r18 || stw r18, [p3] += 4",
                "    add r18, r0, r25",
                "    add r19, r19, r18 || stw r18, [p3] += 4",
            ]
            loaded = (LOAD_FIRST + LOAD_STEP * (number % LOAD_WORDS)) & MASK
            self.main_results += [loaded, result(function)]
            self.stores += 2

    def reti_cases(self):
        for distance in range(DISTANCES):
            for function in FUNCTIONS:
                label = "ret_%d_%s" % (distance, function)
                body = ["    li r8, %s" % label, "    mtsr epc, r8", "    reti", label + ":"]
                self.case("RETI, %s after %d" % (function.upper(), distance), body + fillers(distance),
                          function)

    def trap_cases(self):
        for distance in range(DISTANCES):
            for function in TRAP_FUNCTIONS:
                label = "trap_%d_%s" % (distance, function)
                body = [label + ":", "    trap %d" % distance]
                self.case("TRAP, %s after %d" % (function.upper(), distance), body + fillers(distance),
                          function)
                self.traps.append(label)

    def irq_block(self, function):
        label = "irq_%s" % function
        self.lines += [
            "",
            "    # interrupt after 1 to %d cycles, %s after %d" % (IRQ_DELAYS, function.upper(),
                                                                  IRQ_FILLERS),
            "    addi r16, r0, 1",
            label + ":",
            "    addi r22, r15, 1",
            "    stw r16, [p7+4]",
        ]
        self.lines += fillers(IRQ_FILLERS) + [divide(function)] + reader()
        self.lines += [
            label + "_wait:",
            "    bne r15, r22, %s_wait" % label,
            "    addi r16, r16, 1",
            "    slti r20, r16, %d" % (IRQ_DELAYS + 1),
            "    bne r20, r0, %s" % label,
        ]
        self.main_results += [result(function)] * IRQ_DELAYS
        self.interrupts += IRQ_DELAYS
        self.stores += IRQ_DELAYS

    def text(self):
        head = [
            "# " + "=" * 77,
            "# div_flush.s : divides issued around the cycle of a WB flush",
            "# " + "=" * 77,
            "# Generated by dv/core/gen_div_flush.py; edit the generator, not this file.",
            "# Each case puts a divide or square root a number of bundles behind an",
            "# MTSR to a loop register, a RETI, a TRAP or an interrupt, and reads its",
            "# result at once. Every handler entry divides before its RETI. The cases",
            "# run twice, first from cold caches, with the backpressure of the models",
            "# off so that the distances hold.",
            '    .include "common.inc"',
            "    .text",
            "    .org 0",
            "start:",
            "    li r1, handler",
            "    mtsr evec, r1",
            "    li r1, TB_DONE",
            "    movar p7, r1",
            "    li r1, 0x%X" % LOAD_BASE,
            "    li r3, 0x%X" % RESULT_BASE,
            "    movar p2, r1 || movar p3, r3",
            "    li r1, 0x%X" % LOAD_FIRST,
        ]
        for word in range(LOAD_WORDS):
            head.append("    stw r1, [p2+%d] || addi r1, r1, 0x%X" % (4 * word, LOAD_STEP))
        head += [
            "    li r2, 0x%X" % DIVIDEND,
            "    addi r21, r0, %d" % DIVISOR,
            "    addi r30, r0, %d" % PASSES,
            "pass:",
            "    mtsr status, r0",
        ]
        tail = [
            "",
            "    di",
            "    addi r30, r30, -1",
            "    bne r30, r0, pass",
            "    stw r0, [p7+0]",
            "halt:",
            "    j halt",
            "",
            "# exceptions resume after their bundle, interrupts at EPC",
            "handler:",
            "    mfsr r11, cause",
            "    mfsr r12, epc",
            "    addi r13, r0, 16",
            "    beq r11, r13, handler_irq",
            "    addi r12, r12, 4 || addi r14, r14, 1",
            "    mtsr epc, r12",
            "    j handler_divide",
            "handler_irq:",
            "    stw r0, [p7+8] || addi r15, r15, 1",
            "handler_divide:",
            divide("div", "r23"),
            "    add r17, r17, r23",
            divide("sqrt", "r23"),
            "    add r17, r17, r23",
            "    reti",
        ]
        entries = PASSES * (len(self.traps) + self.interrupts)
        handler_sum = (entries * (result("div") + result("sqrt"))) & MASK
        main_sum = (PASSES * sum(self.main_results)) & MASK
        expects = ["", "# inject quiet 0"]
        for _ in range(PASSES):
            expects += ["# expect exc trap at %s" % label for label in self.traps]
        expects += [
            "# expect r14 = %d" % (PASSES * len(self.traps)),
            "# expect r15 = %d" % (PASSES * self.interrupts),
            "# expect r17 = 0x%08X" % handler_sum,
            "# expect r19 = 0x%08X" % main_sum,
            "# expect p3 = 0x%X" % (RESULT_BASE + 4 * PASSES * self.stores),
        ]
        return "\n".join(head + self.lines + tail + expects) + "\n"


def main():
    program = Program()
    program.mtsr_cases()
    program.mtsr_load_cases()
    program.reti_cases()
    program.trap_cases()
    program.lines += ["", "    ei"]
    for function in TRAP_FUNCTIONS:
        program.irq_block(function)
    with open(OUTPUT, "w") as handle:
        handle.write(program.text())


if __name__ == "__main__":
    main()
