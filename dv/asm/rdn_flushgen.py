#!/usr/bin/env python3
# =============================================================================
# rdn_flushgen.py : writes the bundle-behind-flush test programs
# =============================================================================
"""Writes the flush_* and divide_handler programs in dv/tests/cases.

Every case puts one bundle of an instruction class, the victim, a swept
number of bundles behind the cause of a WB flush, so that at one distance
it is in IS in the flush cycle and is dropped. The bundles between the
cause and the victim read its destinations, so state that the dropped copy
left in the issue stage is met before the refetched copy replaces it. The
testbench compares every commit with the instruction-set simulator. Each
program runs its cases from cold caches and then warm.
"""

import argparse

FUNCTIONS = ["div", "divu", "rem", "remu", "sqrt"]
LOOP_REGISTERS = ["ls0", "le0", "lc0", "ls1", "le1", "lc1"]
DISTANCES = 4
IRQ_DISTANCES = 8
LOAD_BASE = 0x1000
LOAD_WORDS = 8
SCRATCH = 0x1800
SCRATCH_WORDS = 8
RESULT_BASE = 0x2000
VALUE = 0x9E3779B9
CAUSE_ILLEGAL = 1
CAUSE_MISALIGNED = 5
CAUSE_MMIO = 8
CAUSE_TRAP = 9
CAUSE_INTERRUPT = 16
IRQ_CORE_BELL = 25


# -----------------------------------------------------------------------------
# victims
# -----------------------------------------------------------------------------
# Each victim is a name, the probe bundle that reads its destinations, its
# own lines (the victim bundle first, then any labels it jumps to) and the
# readers behind it. {tag} makes labels unique per case.
ADD_PROBE = "add r9, r5, r6 || add r11, r7, r0"

VICTIMS = [
    ("ALU", ADD_PROBE,
     ["add r5, r2, r3 || sub r6, r2, r4"],
     ["add r18, r5, r6", "sub r6, r18, r5 || xor r19, r6, r2"]),
    ("shift and immediate", ADD_PROBE,
     ["slli r5, r2, 3 || addi r7, r6, 7"],
     ["add r18, r5, r7", "addi r7, r0, 1 || srai r19, r5, 2"]),
    ("MUL", ADD_PROBE,
     ["mul r5, r2, r4"],
     ["add r18, r5, r0", "addi r5, r0, 1 || mulq r6, r2, r2", "add r19, r6, r5"]),
    ("MULH beside ALU", ADD_PROBE,
     ["mulh r6, r2, r2 || add r7, r2, r4"],
     ["add r18, r6, r7", "mulhu r6, r2, r3 || addi r7, r0, 0", "addi r6, r0, 2"]),
    ("MAC", "amovlo r9, a1 || amovhi r11, a2",
     ["mac a1, r2, r4"],
     ["amovlo r18, a1", "aext.rnd r19, a1, 4"]),
    ("MAC pair", "amovlo r9, a1 || amovhi r11, a2",
     ["mac.set.frac a2, r2, r3 || mac.sub a1, r3, r4"],
     ["mac a2, r2, r2", "amovhi r18, a2 || amovlo r19, a1"]),
    ("ASET", "amovg r9, a3 || amovhi r11, a2",
     ["asetlo a3, r2 || asethi a2, r3"],
     ["amovlo r18, a3 || amovhi r19, a2", "mac a3, r2, r4", "amovlo r18, a3"]),
    ("ACLR", "amovlo r9, a3 || amovg r11, a3",
     ["aclr a3"],
     ["amovlo r18, a3", "mac a3, r3, r4"]),
    ("AEXT and AMOV", ADD_PROBE,
     ["aext.sat r5, a1, 8 || amovlo r6, a2"],
     ["add r18, r5, r6", "addi r5, r0, 3"]),
    ("load word", ADD_PROBE,
     ["ldw r5, [p2+4]"],
     ["add r18, r5, r0", "addi r5, r0, 4"]),
    ("load pair and half", ADD_PROBE,
     ["ldd r6, [p2+8] || ldh r5, [p2+2]"],
     ["add r18, r6, r7", "add r19, r5, r0"]),
    ("load post-increment", "movra r9, p4 || add r11, r5, r0",
     ["ldw r5, [p4] += 4"],
     ["ldw r6, [p4+0]", "movra r18, p4 || add r19, r5, r6"]),
    ("load circular", "movra r9, p5 || add r11, r5, r0",
     ["ldw r5, [p5] circ"],
     ["ldw r6, [p5] circ", "movra r18, p5 || add r19, r5, r6"]),
    ("load bit-reversed", "movra r9, p7 || add r11, r5, r0",
     ["ldw r5, [p7] brev"],
     ["ldw r6, [p7] brev", "movra r18, p7 || add r19, r5, r6"]),
    ("load from the register space", ADD_PROBE,
     ["ldw r5, [p6+CTRL_IRQ_EN]"],
     ["add r18, r5, r0"]),
    ("store post-increment", "movra r9, p4 || add r11, r5, r0",
     ["stw r2, [p4] += 4"],
     ["ldw r5, [p4-4]", "movra r18, p4 || add r19, r5, r0"]),
    ("store pair", ADD_PROBE,
     ["std r6, [p4+8]"],
     ["ldw r5, [p4+12]", "add r18, r5, r0"]),
    ("store to the register space", "movra r9, p6 || add r11, r5, r0",
     ["stw r27, [p6+CTRL_IRQ_CORE]"],
     ["ldw r18, [p6+CTRL_IRQ_CORE]"]),
    ("MOVAR", "movra r9, p1 || add r11, r5, r0",
     ["movar p1, r29"],
     ["ldw r5, [p1+0]", "movra r18, p1 || add r19, r5, r0"]),
    ("AADDI", "movra r9, p1 || add r11, r5, r0",
     ["aaddi p1, 8"],
     ["ldw r5, [p1+0]", "movra r18, p1 || add r19, r5, r0"]),
    ("MOVRA", ADD_PROBE,
     ["movra r5, p2 || movra r6, p3"],
     ["add r18, r5, r6"]),
    ("branch taken", ADD_PROBE,
     ["beq r4, r4, taken{tag}", "    trap TEST_FAIL", "taken{tag}:"],
     ["addi r18, r0, 1"]),
    ("branch not taken", ADD_PROBE,
     ["bne r4, r4, never{tag}", "never{tag}:"],
     ["addi r18, r0, 2"]),
    ("J", ADD_PROBE,
     ["j jump{tag}", "    trap TEST_FAIL", "jump{tag}:"],
     ["addi r18, r0, 3"]),
    ("CALL", "add r9, r31, r0 || add r11, r5, r0",
     ["call call{tag}", "    trap TEST_FAIL", "call{tag}:"],
     ["add r18, r31, r0", "addi r31, r0, 0"]),
    ("CALLR", "add r9, r31, r12 || add r11, r5, r0",
     ["callr r12", "    trap TEST_FAIL", "target{tag}:"],
     ["add r18, r31, r0", "addi r31, r0, 0"]),
    ("JR", "add r9, r31, r12 || add r11, r5, r0",
     ["jr r12", "    trap TEST_FAIL", "target{tag}:"],
     ["addi r18, r0, 4"]),
    ("LOOP", ADD_PROBE,
     ["loop 0, 2, loop{tag}", "    addi r5, r5, 1", "loop{tag}:"],
     ["mfsr r18, lc0", "mfsr r19, ls0", "add r18, r5, r0"]),
    ("LOOP from a register", ADD_PROBE,
     ["loop 1, r4, loop{tag}", "    addi r5, r5, 1 || add r6, r6, r4", "loop{tag}:"],
     ["mfsr r18, lc1", "mfsr r19, le1", "add r18, r5, r6"]),
    ("MTSR", "mfsr r9, badaddr || add r11, r5, r0",
     ["mtsr badaddr, r2"],
     ["mfsr r18, badaddr", "add r19, r18, r0"]),
    ("MTSR to a loop register", "mfsr r9, ls1 || add r11, r5, r0",
     ["mtsr ls1, r3"],
     ["mfsr r18, ls1", "add r19, r18, r0"]),
    ("MFSR", ADD_PROBE,
     ["mfsr r5, status"],
     ["add r18, r5, r0", "addi r5, r0, 5"]),
    ("BARRIER", "stw r9, [p4+16] || add r11, r5, r0",
     ["barrier"],
     ["ldw r18, [p4+16]"]),
    ("NOP", ADD_PROBE,
     ["nop"],
     ["addi r18, r0, 5"]),
    ("DI", ADD_PROBE,
     ["di"],
     ["mfsr r18, status", "ei"]),
    ("TRAP", ADD_PROBE,
     ["trap 0x7F"],
     ["add r18, r14, r0"]),
]

# the faulting bundle of each exception, taken in turn by victim
EXCEPTIONS = {
    "trap": ("TRAP", "trap 0x%X"),
    "misaligned": ("misaligned load", "ldw r20, [p2+2]"),
    "illegal": ("illegal instruction", ".syl 0x3C000000"),
    "mmio": ("register-space error", "ldw r20, [p0+0]"),
}
EXCEPTION_ORDER = ["trap", "misaligned", "illegal", "mmio"]


def divide_victim(function):
    operands = "r2" if function == "sqrt" else "r2, r4"
    return (function.upper(), ADD_PROBE,
            ["%s r5, %s" % (function, operands)],
            ["add r18, r5, r0", "addi r5, r0, 6"])


# -----------------------------------------------------------------------------
# program pieces
# -----------------------------------------------------------------------------
def banner(name, title):
    return [
        "// " + "=" * 77,
        "// %s : %s" % (name, title),
        "// " + "=" * 77,
        "// Generated by dv/asm/rdn_flushgen.py; edit the generator, not this file.",
        "// The distance of a case counts the bundles between the flush and the victim.",
    ]


def victim_lines(victim, tag):
    lines = []
    for line in victim[2]:
        text = line.format(tag=tag)
        lines.append(text if text.startswith("    ") or text.endswith(":") else "    " + text)
    return lines


def case_setup(victim, tag):
    lines = ["    movar p4, r3 || movar p1, r3", "    movar p5, r28 || movar p7, r29"]
    if victim[0] in ("CALLR", "JR"):
        lines.append("    li r12, target%s" % tag)
    return lines


def approach(victim, distance, tag):
    return ["    " + victim[1]] * distance + victim_lines(victim, tag)


def finish(victim, number):
    lines = ["    " + line for line in victim[3]]
    lines += [
        "    addi r10, r0, %d" % number,
        "    stw r18, [p3] += 8 || stw r10, [p3+4]",
    ]
    return lines


def refetch_case(cause, number, victim, distance):
    tag = "_%d" % number
    register = LOOP_REGISTERS[number % len(LOOP_REGISTERS)]
    lines = ["// case %d: %s, %s at distance %d" % (number, cause_name(cause, register), victim[0], distance)]
    lines += case_setup(victim, tag)
    if cause == "reti":
        lines += ["    li r8, return%s" % tag, "    mtsr epc, r8", "    reti", "return%s:" % tag]
    elif cause == "loopreg":
        lines += ["    mfsr r8, %s" % register, "    mtsr %s, r8" % register]
    elif cause in EXCEPTIONS:
        fault = EXCEPTIONS[cause][1]
        if cause == "trap":
            fault %= 0x100 + number
        lines += ["    li r25, tail_plain", "    " + fault]
    else:
        lines += ["    li r25, tail_plain", "    stw r26, [p6+CTRL_CORE_BELL]"]
    lines += approach(victim, distance, tag)
    lines += finish(victim, number)
    return lines


def tail_case(number, victim, distance, through):
    tag = "_%d" % number
    title = "handler RETI" if through == "trap" else "interrupt handler RETI"
    lines = ["// case %d: %s, %s at distance %d" % (number, title, victim[0], distance)]
    lines += case_setup(victim, tag)
    lines += ["    li r25, tail%s" % tag]
    if through == "trap":
        lines += ["    trap 0x%X" % (0x100 + number)]
    else:
        lines += ["    stw r26, [p6+CTRL_CORE_BELL]"]
    lines += ["    " + victim[1]]
    lines += finish(victim, number)
    tail = ["tail%s:" % tag, "    reti"] + approach(victim, distance, tag) + ["    trap TEST_FAIL"]
    return lines, tail


def cause_name(cause, register):
    if cause == "reti":
        return "RETI to the next bundle"
    if cause == "loopreg":
        return "%s written back" % register.upper()
    if cause in EXCEPTIONS:
        return EXCEPTIONS[cause][0]
    return "doorbell"


def setup_program():
    lines = [
        '.include "rdn_test.inc"',
        "",
        ".org 0",
        "    li r1, handler",
        "    mtsr evec, r1",
        "    li r25, tail_plain",
        "    li r1, MMIO_ABSENT",
        "    movar p0, r1",
        "    li r1, MMIO_CTRL",
        "    movar p6, r1",
        "    lui r27, 0x%X" % ((1 << IRQ_CORE_BELL) >> 16),
        "    addi r26, r0, 1",
        "    stw r27, [p6+CTRL_IRQ_EN]",
        "    stw r27, [p6+CTRL_IRQ_CORE]",
        "    li r29, 0x%X" % LOAD_BASE,
        "    li r3, 0x%X" % SCRATCH,
        "    movar p2, r29 || movar b5, r29",
        "    addi r1, r0, %d" % (4 * LOAD_WORDS),
        "    addi r28, r0, 4",
        "    movar l5, r1 || movar m5, r28",
        "    addi r1, r0, 16",
        "    movar m7, r1 || addi r28, r29, %d" % (4 * (LOAD_WORDS - 2)),
        "",
        "// data words, then a scratch area in whole words",
        "    li r1, 0x13579BDF",
    ]
    for word in range(LOAD_WORDS):
        lines.append("    stw r1, [p2+%d] || addi r1, r1, 0x111" % (4 * word))
    lines.append("    movar p4, r3")
    for word in range(SCRATCH_WORDS):
        lines.append("    stw r1, [p4+%d] || addi r1, r1, 0x111" % (4 * word))
    lines += [
        "    li r2, 0x%X" % VALUE,
        "    addi r4, r0, 3",
        "    asetlo a1, r2 || asethi a2, r2",
        "",
        "// the cases twice, from cold caches and then warm",
        "    addi r30, r0, 2",
        "pass:",
        "    li r1, 0x%X" % RESULT_BASE,
        "    movar p3, r1 || addi r14, r0, 0",
        "    addi r15, r0, 0 || addi r5, r0, 0",
    ]
    return lines


def closing(exceptions, interrupts):
    return [
        "",
        "// every exception and interrupt taken once",
        "    di",
        "    addi r13, r0, %d" % exceptions,
        "    bne r14, r13, fail",
        "    addi r13, r0, %d" % interrupts,
        "    bne r15, r13, fail",
        "    addi r30, r30, -1",
        "    beq r30, r0, passed",
        "    j pass",
        "passed:",
        "    trap TEST_PASS",
        "fail:",
        "    trap TEST_FAIL",
    ]


def handler(divides):
    lines = [
        "",
        "// Exceptions resume after their one-syllable bundle, interrupts at EPC.",
        "// The handler reads every destination of the victims, so that a reader",
        "// held for good by state of a dropped bundle shows here as well.",
        "handler:",
        "    mfsr r20, cause",
        "    mfsr r21, epc",
        "    addi r22, r0, %d" % CAUSE_INTERRUPT,
        "    beq r20, r22, handler_interrupt",
        "    addi r22, r0, %d" % CAUSE_TRAP,
        "    beq r20, r22, handler_exception",
        "    addi r22, r0, %d" % CAUSE_MISALIGNED,
        "    beq r20, r22, handler_exception",
        "    addi r22, r0, %d" % CAUSE_ILLEGAL,
        "    beq r20, r22, handler_exception",
        "    addi r22, r0, %d" % CAUSE_MMIO,
        "    beq r20, r22, handler_exception",
        "    trap TEST_FAIL",
        "handler_exception:",
        "    addi r21, r21, 4 || addi r14, r14, 1",
        "    mtsr epc, r21",
        "    j handler_probe",
        "handler_interrupt:",
        "    stw r27, [p6+CTRL_IRQ_PEND] || addi r15, r15, 1",
        "",
        "// destinations of every victim",
        "handler_probe:",
        "    add r20, r5, r6 || add r21, r7, r31 || movra r22, p1 || movra r23, p4",
        "    amovlo r20, a1 || amovhi r21, a2 || movra r22, p5 || movra r23, p7",
        "    amovg r20, a3 || add r21, r18, r19 || mfsr r22, lc1",
    ]
    if divides:
        lines += ["", "// the handler's own divides, each result read at once"]
        for function in FUNCTIONS:
            operands = "r2" if function == "sqrt" else "r2, r4"
            lines += ["    %s r23, %s" % (function, operands), "    add r17, r17, r23"]
    lines += ["    jr r25", "", "tail_plain:", "    reti", "    trap TEST_FAIL"]
    return lines


# -----------------------------------------------------------------------------
# programs
# -----------------------------------------------------------------------------
def class_cases(cause):
    if cause == "tail":
        return [("tail_trap", victim, distance) for victim in VICTIMS for distance in range(DISTANCES)]
    if cause == "exception":
        return [(EXCEPTION_ORDER[index % len(EXCEPTION_ORDER)], victim, distance)
                for index, victim in enumerate(VICTIMS) for distance in range(DISTANCES)]
    distances = IRQ_DISTANCES if cause == "irq" else DISTANCES
    return [(cause, victim, distance) for victim in VICTIMS for distance in range(distances)]


def divide_cases():
    cases = []
    for cause in ("tail_trap", "tail_irq"):
        for function in FUNCTIONS:
            for distance in range(DISTANCES):
                cases.append((cause, divide_victim(function), distance))
    for function in FUNCTIONS:
        for distance in range(IRQ_DISTANCES):
            cases.append(("irq", divide_victim(function), distance))
    return cases


PROGRAMS = {
    "flush_reti": ("bundles of every class behind a RETI to the next bundle",
                   lambda: class_cases("reti"), False),
    "flush_loopreg": ("bundles of every class behind an MTSR to a loop register",
                      lambda: class_cases("loopreg"), False),
    "flush_exception": ("bundles of every class behind an exception", lambda: class_cases("exception"),
                        False),
    "flush_irq": ("bundles of every class behind a doorbell interrupt", lambda: class_cases("irq"), False),
    "flush_tail": ("bundles of every class behind the RETI of a handler", lambda: class_cases("tail"), False),
    "divide_handler": ("divides behind the entry and RETI of handlers that divide", divide_cases, True),
}


def program_lines(name, only):
    title, cases, divides = PROGRAMS[name]
    numbered = list(enumerate(cases()))
    if only is not None:
        numbered = [numbered[only]]
    lines = banner(name + ".s", title) + setup_program()
    tail_lines = []
    exceptions = interrupts = 0
    enabled = False
    for number, (cause, victim, distance) in numbered:
        interrupt = cause in ("irq", "tail_irq")
        if interrupt and not enabled:
            lines += ["", "    ei"]
            enabled = True
        if cause.startswith("tail_"):
            body, tail = tail_case(number, victim, distance, cause[5:])
            tail_lines += [""] + tail
        else:
            body = refetch_case(cause, number, victim, distance)
        lines += [""] + body
        if interrupt:
            interrupts += 1
        elif cause in EXCEPTIONS or cause == "tail_trap":
            exceptions += 1
        if victim[0] == "TRAP" and not cause.startswith("tail_"):
            exceptions += 1
    lines += closing(exceptions, interrupts)
    lines += handler(divides)
    if tail_lines:
        lines += ["", "// the bundles behind each RETI are fetched on a flushed path only"] + tail_lines
    return lines


def main():
    parser = argparse.ArgumentParser(description="writes the bundle-behind-flush test programs")
    parser.add_argument("program", choices=sorted(PROGRAMS))
    parser.add_argument("-o", "--output")
    parser.add_argument("--only", type=int, help="one case by number")
    parser.add_argument("--count", action="store_true", help="print the number of cases and stop")
    args = parser.parse_args()
    if args.count:
        print(len(PROGRAMS[args.program][1]()))
        return
    if not args.output:
        parser.error("-o is required")
    with open(args.output, "w") as handle:
        handle.write("\n".join(program_lines(args.program, args.only)) + "\n")


if __name__ == "__main__":
    main()
