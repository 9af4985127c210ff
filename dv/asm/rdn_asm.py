#!/usr/bin/env python3
# =============================================================================
# rdn_asm.py : two-pass assembler for Redondo-DSP programs
# =============================================================================

import argparse
import ast
import os
import re
import sys

# =============================================================================
# Encoding tables
# =============================================================================

OP_ALU = 0x00
OP_ADDI = 0x01
OP_ANDI = 0x02
OP_ORI = 0x03
OP_XORI = 0x04
OP_LUI = 0x05
OP_SHIFTI = 0x06
OP_SLTI = 0x07
OP_SLTIU = 0x08
OP_MUL = 0x09
OP_MAC = 0x0A
OP_ACC = 0x0B
OP_LD = 0x10
OP_ST = 0x11
OP_AGU = 0x12
OP_BR = 0x18
OP_J = 0x19
OP_CALL = 0x1A
OP_JR = 0x1B
OP_LOOP = 0x1C
OP_SYS = 0x1D
OP_DIV = 0x1E

ALU_FUNC = {
    "add": 0x00, "sub": 0x01, "adds": 0x02, "subs": 0x03,
    "and": 0x04, "or": 0x05, "xor": 0x06, "andn": 0x07,
    "sll": 0x08, "srl": 0x09, "sra": 0x0A, "slls": 0x0B,
    "min": 0x0C, "max": 0x0D, "minu": 0x0E, "maxu": 0x0F,
    "slt": 0x13, "sltu": 0x14, "seq": 0x15, "sne": 0x16,
}
ALU_UNARY = {"abs": 0x10, "negs": 0x11, "cls": 0x12}
IMM_OPS = {
    "addi": OP_ADDI, "andi": OP_ANDI, "ori": OP_ORI, "xori": OP_XORI,
    "slti": OP_SLTI, "sltiu": OP_SLTIU,
}
SHIFT_IMM = {"slli": 0x08, "srli": 0x09, "srai": 0x0A, "sllsi": 0x0B}
MUL_FUNC = {"mul": 0, "mulh": 1, "mulhu": 2, "mulq": 3}
MAC_FLAGS = {"sub": 0, "frac": 1, "set": 2, "dual": 3, "sat": 4, "uns": 5}
ACC_TO_ACC = {"aclr": 0x0, "asetlo": 0x5, "asethi": 0x6, "asetg": 0x7}
ACC_TO_GPR = {"amovlo": 0x2, "amovhi": 0x3, "amovg": 0x4}
LD_SIZE = {"ldb": 0, "ldbu": 1, "ldh": 2, "ldhu": 3, "ldw": 4, "ldd": 5}
ST_SIZE = {"stb": 0, "sth": 2, "stw": 4, "std": 5}
AGU_FUNC = {"movar": 0, "movra": 1, "aaddi": 2}
AREG_KIND = {"p": 0, "m": 1, "b": 2, "l": 3}
BR_COND = {"beq": 0, "bne": 1, "blt": 2, "bge": 3, "bltu": 4, "bgeu": 5}
JR_FUNC = {"jr": 0, "callr": 1}
SYS_PLAIN = {"nop": 0x0, "wait": 0x2, "barrier": 0x3, "ei": 0x6, "di": 0x7}
DIV_FUNC = {"div": 0, "divu": 1, "rem": 2, "remu": 3}
SYS_REGS = {
    "status": 0, "epc": 1, "cause": 2, "badaddr": 3, "evec": 4,
    "cycle": 5, "bundles": 6, "macs": 7, "ls0": 8, "le0": 9, "lc0": 10,
    "ls1": 11, "le1": 12, "lc1": 13, "id": 14,
}

NOP_BUNDLE = 0xF4000000

CLASS_ALU = "alu"
CLASS_LS = "ls"
CLASS_CTRL = "ctrl"


class AsmError(Exception):
    pass


# =============================================================================
# Expressions
# =============================================================================

def hi16(value):
    return (value >> 16) & 0xFFFF


def lo16(value):
    return value & 0xFFFF


class Evaluator:
    """Integer expressions over numbers, symbols and + - * / % << >> & | ^ ~."""

    def __init__(self, symbols):
        self.symbols = symbols
        self.functions = {"hi16": hi16, "lo16": lo16}

    def eval(self, text, strict=True):
        text = text.strip()
        if not text:
            raise AsmError("empty expression")

        # symbols may be Python keywords or hold '.' and '$', so rename them
        self.names = {}

        def rename(match):
            key = "_sym%d" % len(self.names)
            self.names[key] = match.group(1)
            return key

        renamed = re.sub(r"(?<![\w.$])([A-Za-z_.$][\w.$]*)", rename, text)
        try:
            tree = ast.parse(renamed, mode="eval")
        except SyntaxError:
            raise AsmError("bad expression '%s'" % text)
        return self._node(tree.body, strict)

    def _node(self, node, strict):
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name):
            key = self.names.get(node.id, node.id).lower()
            if key in self.symbols:
                return self.symbols[key]
            if strict:
                raise AsmError("undefined symbol '%s'" % node.id)
            return 0
        if isinstance(node, ast.UnaryOp):
            operand = self._node(node.operand, strict)
            if isinstance(node.op, ast.USub):
                return -operand
            if isinstance(node.op, ast.UAdd):
                return operand
            if isinstance(node.op, ast.Invert):
                return ~operand
        if isinstance(node, ast.BinOp):
            left = self._node(node.left, strict)
            right = self._node(node.right, strict)
            operators = {
                ast.Add: lambda: left + right,
                ast.Sub: lambda: left - right,
                ast.Mult: lambda: left * right,
                ast.FloorDiv: lambda: left // right,
                ast.Div: lambda: left // right,
                ast.Mod: lambda: left % right,
                ast.LShift: lambda: left << right,
                ast.RShift: lambda: left >> right,
                ast.BitAnd: lambda: left & right,
                ast.BitOr: lambda: left | right,
                ast.BitXor: lambda: left ^ right,
            }
            for kind, action in operators.items():
                if isinstance(node.op, kind):
                    return action()
        if isinstance(node, ast.Call) and isinstance(node.func, ast.Name):
            name = self.names.get(node.func.id, node.func.id).lower()
            if name in self.functions and len(node.args) == 1:
                return self.functions[name](self._node(node.args[0], strict))
        raise AsmError("unsupported expression element")


# =============================================================================
# Operand parsing
# =============================================================================

def gpr(text):
    match = re.fullmatch(r"r(\d+)", text.strip().lower())
    if not match or int(match.group(1)) > 31:
        raise AsmError("expected r0-r31, got '%s'" % text)
    return int(match.group(1))


def accumulator(text):
    match = re.fullmatch(r"a([0-7])", text.strip().lower())
    if not match:
        raise AsmError("expected a0-a7, got '%s'" % text)
    return int(match.group(1))


def address_register(text):
    match = re.fullmatch(r"([pmbl])([0-7])", text.strip().lower())
    if not match:
        raise AsmError("expected p/m/b/l register, got '%s'" % text)
    return AREG_KIND[match.group(1)], int(match.group(2))


def p_register(text):
    kind, index = address_register(text)
    if kind != 0:
        raise AsmError("expected p0-p7, got '%s'" % text)
    return index


def system_register(text):
    key = text.strip().lower()
    if key in SYS_REGS:
        return SYS_REGS[key]
    match = re.fullmatch(r"sr(\d+)", key)
    if match and int(match.group(1)) < 32:
        return int(match.group(1))
    raise AsmError("unknown system register '%s'" % text)


def field(value, width, signed, what):
    if signed:
        low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    else:
        low, high = 0, (1 << width) - 1
    if value < low or value > high:
        raise AsmError("%s %d does not fit in %d bits" % (what, value, width))
    return value & ((1 << width) - 1)


def split_operands(text):
    text = text.strip()
    if not text:
        return []
    return [part.strip() for part in text.split(",")]


# =============================================================================
# Syllable encoder
# =============================================================================

class Syllable:
    def __init__(self, mnemonic, operands, line):
        self.mnemonic = mnemonic
        self.operands = operands
        self.line = line


def syllable_class(word):
    op = (word >> 26) & 0x1F
    if op <= 0x0B:
        return CLASS_ALU
    if 0x10 <= op <= 0x12:
        return CLASS_LS
    if 0x18 <= op <= 0x1E:
        return CLASS_CTRL
    return None


def encode_r(op, rd, ra, rb, func):
    return (op << 26) | (rd << 21) | (ra << 16) | (rb << 11) | func


def encode_i(op, rd, ra, imm):
    return (op << 26) | (rd << 21) | (ra << 16) | imm


def parse_memory(text, evaluator):
    """Returns (mode, p, imm13) for an address operand."""
    text = text.strip().lower()
    match = re.fullmatch(r"\[\s*(p[0-7])\s*\]\s*(circ|brev)", text)
    if match:
        mode = 2 if match.group(2) == "circ" else 3
        return mode, p_register(match.group(1)), 0
    match = re.fullmatch(r"\[\s*(p[0-7])\s*\]\s*\+=\s*(.+)", text)
    if match:
        offset = evaluator.eval(match.group(2))
        return 1, p_register(match.group(1)), field(offset, 13, True, "offset")
    match = re.fullmatch(r"\[\s*(p[0-7])\s*(?:([+-])\s*(.+))?\]", text)
    if match:
        offset = 0
        if match.group(2):
            offset = evaluator.eval(match.group(3))
            if match.group(2) == "-":
                offset = -offset
        return 0, p_register(match.group(1)), field(offset, 13, True, "offset")
    raise AsmError("bad address operand '%s'" % text)


def encode(syllable, pc, evaluator):
    """Encodes one syllable without its stop bit."""
    name = syllable.mnemonic
    ops = syllable.operands
    base, _, suffix = name.partition(".")

    def need(count):
        if len(ops) != count:
            raise AsmError("%s takes %d operands" % (name, count))

    def value(text):
        return evaluator.eval(text)

    def relative(text, width):
        target = value(text)
        delta = target - pc
        if delta % 4:
            raise AsmError("target is not word aligned")
        return field(delta // 4, width, True, "branch offset")

    # raw syllable
    if name == ".syl":
        need(1)
        return value(ops[0]) & 0x7FFFFFFF

    # ALU
    if name in ALU_FUNC:
        need(3)
        return encode_r(OP_ALU, gpr(ops[0]), gpr(ops[1]), gpr(ops[2]), ALU_FUNC[name])
    if name in ALU_UNARY:
        need(2)
        return encode_r(OP_ALU, gpr(ops[0]), gpr(ops[1]), 0, ALU_UNARY[name])
    if name in IMM_OPS:
        need(3)
        imm = value(ops[2])
        signed = name in ("addi", "slti", "sltiu")
        if signed and imm > 0x7FFF:
            raise AsmError("immediate %d does not fit in 16 signed bits" % imm)
        if not signed and imm < 0:
            raise AsmError("immediate %d must not be negative" % imm)
        return encode_i(IMM_OPS[name], gpr(ops[0]), gpr(ops[1]), field(imm, 16, signed, "immediate"))
    if name == "lui":
        need(2)
        return encode_i(OP_LUI, gpr(ops[0]), 0, field(value(ops[1]), 16, False, "immediate"))
    if name in SHIFT_IMM:
        need(3)
        amount = field(value(ops[2]), 5, False, "shift")
        return encode_r(OP_SHIFTI, gpr(ops[0]), gpr(ops[1]), amount, SHIFT_IMM[name])

    # multiply and accumulate
    if name in MUL_FUNC:
        need(3)
        return encode_r(OP_MUL, gpr(ops[0]), gpr(ops[1]), gpr(ops[2]), MUL_FUNC[name])
    if base == "mac":
        need(3)
        flags = 0
        for flag in filter(None, suffix.split(".")):
            if flag not in MAC_FLAGS:
                raise AsmError("unknown MAC flag '%s'" % flag)
            flags |= 1 << MAC_FLAGS[flag]
        return (OP_MAC << 26) | (accumulator(ops[0]) << 23) | (gpr(ops[1]) << 16) | (gpr(ops[2]) << 11) | flags
    if name == "aclr":
        need(1)
        return (OP_ACC << 26) | (accumulator(ops[0]) << 23) | ACC_TO_ACC[name]
    if name in ACC_TO_ACC:
        need(2)
        return (OP_ACC << 26) | (accumulator(ops[0]) << 23) | (gpr(ops[1]) << 16) | ACC_TO_ACC[name]
    if name in ACC_TO_GPR:
        need(2)
        return (OP_ACC << 26) | (gpr(ops[0]) << 21) | (accumulator(ops[1]) << 18) | ACC_TO_GPR[name]
    if base == "aext":
        need(3)
        word = (OP_ACC << 26) | (gpr(ops[0]) << 21) | (accumulator(ops[1]) << 18) | 0x1
        word |= field(value(ops[2]), 6, False, "extract shift") << 12
        for flag in filter(None, suffix.split(".")):
            if flag == "rnd":
                word |= 1 << 11
            elif flag == "sat":
                word |= 1 << 10
            else:
                raise AsmError("unknown AEXT flag '%s'" % flag)
        return word

    # loads, stores and address registers
    if name in LD_SIZE or name in ST_SIZE:
        need(2)
        op, size = (OP_LD, LD_SIZE[name]) if name in LD_SIZE else (OP_ST, ST_SIZE[name])
        reg = gpr(ops[0])
        if size == 5 and reg % 2:
            raise AsmError("64-bit access needs an even register")
        mode, preg, imm = parse_memory(ops[1], evaluator)
        return (op << 26) | (reg << 21) | (mode << 19) | (preg << 16) | (size << 13) | imm
    if name == "movar":
        need(2)
        kind, index = address_register(ops[0])
        return (OP_AGU << 26) | (gpr(ops[1]) << 21) | (kind << 19) | (index << 16) | AGU_FUNC[name]
    if name == "movra":
        need(2)
        kind, index = address_register(ops[1])
        return (OP_AGU << 26) | (gpr(ops[0]) << 21) | (kind << 19) | (index << 16) | AGU_FUNC[name]
    if name == "aaddi":
        need(2)
        kind, index = address_register(ops[0])
        imm = field(value(ops[1]), 14, True, "immediate")
        return (OP_AGU << 26) | (kind << 19) | (index << 16) | (imm << 2) | AGU_FUNC[name]

    # control transfer
    if name in BR_COND:
        need(3)
        offset = relative(ops[2], 13)
        return (OP_BR << 26) | (gpr(ops[0]) << 21) | (gpr(ops[1]) << 16) | (BR_COND[name] << 13) | offset
    if name in ("j", "call"):
        need(1)
        return ((OP_J if name == "j" else OP_CALL) << 26) | relative(ops[0], 26)
    if name in JR_FUNC:
        need(1)
        return (OP_JR << 26) | (gpr(ops[0]) << 16) | JR_FUNC[name]
    if name == "reti":
        need(0)
        return (OP_JR << 26) | 2
    if name == "loop":
        need(3)
        number = value(ops[0])
        if number not in (0, 1):
            raise AsmError("loop number must be 0 or 1")
        word = (OP_LOOP << 26) | (number << 25)
        if re.fullmatch(r"r\d+", ops[1].strip().lower()):
            word |= gpr(ops[1]) << 12
        else:
            word |= (1 << 24) | (field(value(ops[1]), 12, False, "loop count") << 12)
        end = value(ops[2]) - pc
        if end % 4:
            raise AsmError("loop end is not word aligned")
        return word | field(end // 4, 12, False, "loop end offset")

    # system
    if name in SYS_PLAIN:
        need(0)
        return (OP_SYS << 26) | SYS_PLAIN[name]
    if name == "trap":
        need(1)
        return (OP_SYS << 26) | (field(value(ops[0]), 12, False, "trap code") << 4) | 0x1
    if name == "mfsr":
        need(2)
        return (OP_SYS << 26) | (gpr(ops[0]) << 21) | (system_register(ops[1]) << 16) | 0x4
    if name == "mtsr":
        need(2)
        return (OP_SYS << 26) | (system_register(ops[0]) << 16) | (gpr(ops[1]) << 11) | 0x5

    # divide
    if name in DIV_FUNC:
        need(3)
        return encode_r(OP_DIV, gpr(ops[0]), gpr(ops[1]), gpr(ops[2]), DIV_FUNC[name])
    if name == "sqrt":
        need(2)
        return encode_r(OP_DIV, gpr(ops[0]), gpr(ops[1]), 0, 4)

    raise AsmError("unknown mnemonic '%s'" % name)


# =============================================================================
# Source reader
# =============================================================================

class Item:
    """One bundle, data words or alignment gap at a fixed address."""

    def __init__(self, section, address, kind, payload, line, text):
        self.section = section
        self.address = address
        self.kind = kind
        self.payload = payload
        self.line = line
        self.text = text
        self.words = []

    def size(self):
        if self.kind == "bundle":
            return 4 * len(self.payload)
        if self.kind == "words":
            return 4 * len(self.payload)
        return 0


def strip_comment(text):
    for marker in ("//", "#"):
        position = text.find(marker)
        if position >= 0:
            text = text[:position]
    return text.strip()


class Assembler:
    def __init__(self, defines=None):
        self.symbols = dict(defines or {})
        self.items = []
        self.origin = {"text": 0, "data": 0}
        self.errors = []

    def error(self, line, message):
        self.errors.append("line %d: %s" % (line, message))

    # -------------------------------------------------------------------------
    # pass 1: addresses and symbols
    # -------------------------------------------------------------------------
    def first_pass(self, lines):
        section = "text"
        location = dict(self.origin)
        evaluator = Evaluator(self.symbols)

        for number, raw in enumerate(lines, 1):
            text = strip_comment(raw)
            while True:
                match = re.match(r"^([A-Za-z_.$][\w.$]*)\s*:(?!:)", text)
                if not match:
                    break
                label = match.group(1).lower()
                if label in self.symbols:
                    self.error(number, "label '%s' defined twice" % match.group(1))
                self.symbols[label] = location[section]
                text = text[match.end():].strip()
            if not text:
                continue

            directive = text.split(None, 1)
            head = directive[0].lower()
            rest = directive[1] if len(directive) > 1 else ""
            try:
                if head in (".text", ".data"):
                    section = head[1:]
                elif head == ".org":
                    location[section] = evaluator.eval(rest)
                elif head == ".align":
                    step = evaluator.eval(rest)
                    if step <= 0 or step & (step - 1) or step % 4:
                        raise AsmError(".align takes a power of two of at least 4")
                    aligned = (location[section] + step - 1) & ~(step - 1)
                    gap = (aligned - location[section]) // 4
                    if gap:
                        filler = NOP_BUNDLE if section == "text" else 0
                        item = Item(section, location[section], "words", [str(filler)] * gap, number, raw.rstrip())
                        self.items.append(item)
                    location[section] = aligned
                elif head in (".equ", ".set"):
                    name, expression = [part.strip() for part in rest.split(",", 1)]
                    self.symbols[name.lower()] = evaluator.eval(expression)
                elif head == ".word":
                    item = Item(section, location[section], "words", split_operands(rest), number, raw.rstrip())
                    self.items.append(item)
                    location[section] += item.size()
                elif head == ".space":
                    count = evaluator.eval(rest)
                    if count % 4:
                        raise AsmError(".space takes a multiple of 4 bytes")
                    item = Item(section, location[section], "words", ["0"] * (count // 4), number, raw.rstrip())
                    self.items.append(item)
                    location[section] += count
                elif head == "li":
                    operands = split_operands(rest)
                    if len(operands) != 2:
                        raise AsmError("li takes 2 operands")
                    for syllables in (
                        [Syllable("lui", [operands[0], "hi16(%s)" % operands[1]], number)],
                        [Syllable("ori", [operands[0], operands[0], "lo16(%s)" % operands[1]], number)],
                    ):
                        item = Item(section, location[section], "bundle", syllables, number, raw.rstrip())
                        self.items.append(item)
                        location[section] += item.size()
                elif head.startswith("."):
                    if head != ".syl":
                        raise AsmError("unknown directive '%s'" % head)
                    self._bundle(section, location, text, number, raw)
                else:
                    self._bundle(section, location, text, number, raw)
            except AsmError as problem:
                self.error(number, str(problem))

    def _bundle(self, section, location, text, number, raw):
        syllables = []
        for part in text.split("||"):
            part = part.strip()
            if not part:
                raise AsmError("empty syllable")
            pieces = part.split(None, 1)
            mnemonic = pieces[0].lower()
            operands = split_operands(pieces[1]) if len(pieces) > 1 else []
            syllables.append(Syllable(mnemonic, operands, number))
        if len(syllables) > 4:
            raise AsmError("a bundle holds at most four syllables")
        item = Item(section, location[section], "bundle", syllables, number, raw.rstrip())
        self.items.append(item)
        location[section] += item.size()

    # -------------------------------------------------------------------------
    # pass 2: encoding
    # -------------------------------------------------------------------------
    def second_pass(self, check_bundles=True):
        evaluator = Evaluator(self.symbols)
        for item in self.items:
            try:
                if item.kind == "words":
                    item.words = [evaluator.eval(text) & 0xFFFFFFFF for text in item.payload]
                    continue
                words = [encode(syllable, item.address, evaluator) for syllable in item.payload]
                words[-1] |= 1 << 31
                if check_bundles:
                    self._check_bundle(item.payload, words)
                item.words = words
            except AsmError as problem:
                self.error(item.line, str(problem))

    def _check_bundle(self, syllables, words):
        if any(s.mnemonic == ".syl" for s in syllables):
            return
        classes = [syllable_class(word) for word in words]
        alu = classes.count(CLASS_ALU)
        ls = classes.count(CLASS_LS)
        ctrl = classes.count(CLASS_CTRL)
        if alu > 2 or ls > 2 or ctrl > 1 or (ls == 2 and ctrl == 1):
            raise AsmError("bundle needs more slots than exist (use .syl to force)")

    def assemble(self, lines, check_bundles=True):
        self.first_pass(lines)
        if not self.errors:
            self.second_pass(check_bundles)
        return not self.errors

    # -------------------------------------------------------------------------
    # output
    # -------------------------------------------------------------------------
    def image(self, section):
        """Returns {byte address: word} of one section."""
        memory = {}
        for item in self.items:
            if item.section != section:
                continue
            for index, word in enumerate(item.words):
                address = item.address + 4 * index
                if address in memory:
                    raise AsmError("address 0x%08x written twice" % address)
                memory[address] = word
        return memory

    def listing(self):
        rows = []
        for item in self.items:
            first = True
            for index, word in enumerate(item.words):
                address = item.address + 4 * index
                source = item.text if first else ""
                rows.append("%-4s %08x  %08x  %s" % (item.section[0], address, word, source))
                first = False
        return "\n".join(rows) + "\n"


def hex_text(memory):
    lines = []
    expected = None
    for address in sorted(memory):
        if address != expected:
            lines.append("@%08x" % (address // 4))
        lines.append("%08x" % memory[address])
        expected = address + 4
    return "\n".join(lines) + "\n"


def expand_includes(lines, directories, depth=0):
    """Replaces each .include "file" line by the lines of that file."""
    if depth > 8:
        raise AsmError("includes nested too deeply")
    result = []
    for raw in lines:
        match = re.match(r'^\s*\.include\s+"([^"]+)"', raw)
        if not match:
            result.append(raw)
            continue
        for directory in directories:
            path = os.path.join(directory, match.group(1))
            if os.path.exists(path):
                break
        else:
            raise AsmError("include file '%s' not found" % match.group(1))
        with open(path) as handle:
            inner = handle.read().splitlines()
        result.extend(expand_includes(inner, [os.path.dirname(path)] + directories, depth + 1))
    return result


def assemble_text(text, defines=None, check_bundles=True, directory=".", include_path=()):
    """Assembles source text; returns (assembler, errors)."""
    assembler = Assembler(defines)
    try:
        lines = expand_includes(text.splitlines(), [directory] + list(include_path))
    except (AsmError, OSError) as problem:
        return assembler, [str(problem)]
    assembler.assemble(lines, check_bundles)
    return assembler, assembler.errors


# =============================================================================
# Command line
# =============================================================================

def main(argv=None):
    parser = argparse.ArgumentParser(description="Redondo-DSP assembler")
    parser.add_argument("source")
    parser.add_argument("-o", "--output", required=True, help="code image (hex words)")
    parser.add_argument("-d", "--data", help="DMEM image of the .data section")
    parser.add_argument("-l", "--listing", help="listing file")
    parser.add_argument("-I", "--include", action="append", default=[], help="include folder")
    parser.add_argument("-D", "--define", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--no-check", action="store_true", help="allow over-full bundles")
    args = parser.parse_args(argv)

    defines = {}
    for definition in args.define:
        name, _, text = definition.partition("=")
        defines[name.lower()] = int(text or "1", 0)

    with open(args.source) as handle:
        source = handle.read()
    assembler, errors = assemble_text(source, defines, not args.no_check, os.path.dirname(args.source),
                                      args.include)
    if errors:
        for message in errors:
            sys.stderr.write("%s:%s\n" % (args.source, message))
        return 1

    try:
        code = assembler.image("text")
        data = assembler.image("data")
    except AsmError as problem:
        sys.stderr.write("%s: %s\n" % (args.source, problem))
        return 1
    with open(args.output, "w") as handle:
        handle.write(hex_text(code))
    if args.data:
        with open(args.data, "w") as handle:
            handle.write(hex_text(data))
    elif data:
        sys.stderr.write("%s: .data section given but no --data file\n" % args.source)
        return 1
    if args.listing:
        with open(args.listing, "w") as handle:
            handle.write(assembler.listing())
    return 0


if __name__ == "__main__":
    sys.exit(main())
