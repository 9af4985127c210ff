#!/usr/bin/env python3
# =============================================================================
# test_asm.py : encoding checks of the assembler
# =============================================================================

import os
import sys
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import rdn_asm  # noqa: E402


def words_of(source, base=0):
    text = ".org %d\n%s\n" % (base, source)
    assembler, errors = rdn_asm.assemble_text(text)
    if errors:
        raise AssertionError("; ".join(errors))
    image = assembler.image("text")
    return [image[address] for address in sorted(image)]


# Each expected word was encoded by hand from the syllable format tables.
SINGLE = [
    ("add r1, r2, r3", 0x80221800),
    ("sub r5, r6, r7", 0x80A63801),
    ("sne r31, r30, r29", 0x83FEE816),
    ("abs r9, r10", 0x812A0010),
    ("cls r1, r1", 0x80210012),
    ("addi r1, r0, -1", 0x8420FFFF),
    ("andi r2, r3, 0xFFFF", 0x8843FFFF),
    ("sltiu r4, r5, 7", 0xA0850007),
    ("lui r31, 0x1234", 0x97E01234),
    ("srai r4, r4, 31", 0x9884F80A),
    ("sllsi r1, r2, 3", 0x9822180B),
    ("mulq r7, r8, r9", 0xA4E84803),
    ("mac a0, r1, r2", 0xA8011000),
    ("mac.frac.sat a3, r8, r9", 0xA9884812),
    ("mac.sub.set.dual.uns a7, r31, r31", 0xAB9FF82D),
    ("aclr a5", 0xAE800000),
    ("asetg a2, r6", 0xAD060007),
    ("amovhi r12, a6", 0xAD980003),
    ("aext.rnd.sat r2, a1, 31", 0xAC45FC01),
    ("aext r2, a1, 0", 0xAC440001),
    ("ldw r3, [p2+8]", 0xC0628008),
    ("ldbu r3, [p2-1]", 0xC0623FFF),
    ("std r4, [p1] += -8", 0xC489BFF8),
    ("ldh r1, [p7] circ", 0xC0374000),
    ("ldw r1, [p0] brev", 0xC0388000),
    ("stb r0, [p0]", 0xC4000000),
    ("movar b4, r2", 0xC8540000),
    ("movra r2, l1", 0xC8590001),
    ("aaddi m3, -4", 0xC80BFFF2),
    ("j 0x40", 0xE4000010),
    ("call -8", 0xEBFFFFFE),
    ("jr r31", 0xEC1F0000),
    ("callr r4", 0xEC040001),
    ("reti", 0xEC000002),
    ("trap 0xFFF", 0xF400FFF1),
    ("nop", 0xF4000000),
    ("wait", 0xF4000002),
    ("barrier", 0xF4000003),
    ("ei", 0xF4000006),
    ("di", 0xF4000007),
    ("mfsr r3, macs", 0xF4670004),
    ("mtsr evec, r5", 0xF4042805),
    ("mtsr sr20, r1", 0xF4140805),
    ("div r1, r2, r3", 0xF8221800),
    ("remu r1, r2, r3", 0xF8221803),
    ("sqrt r2, r3", 0xF8430004),
]


class Encoding(unittest.TestCase):
    def test_single_syllables(self):
        for source, expected in SINGLE:
            with self.subTest(source=source):
                self.assertEqual(words_of(source), [expected])

    def test_branch_backward(self):
        words = words_of("target: nop\n.org 0x110\nbne r1, r2, target", 0x100)
        self.assertEqual(words[-1], 0xE0223FFC)

    def test_loop(self):
        words = words_of("loop 1, 100, end\n.org 0x220\nend: nop", 0x200)
        self.assertEqual(words[0], 0xF3064008)
        words = words_of("loop 0, r7, end\nnop\nend: nop", 0x200)
        self.assertEqual(words[0], 0xF0007002)

    def test_bundle_stop_bit(self):
        words = words_of("add r1, r2, r3 || ldw r4, [p0] || nop")
        self.assertEqual(words, [0x00221800, 0x40808000, 0xF4000000])

    def test_raw_syllable(self):
        words = words_of(".syl 0x3C000000 || nop")
        self.assertEqual(words, [0x3C000000, 0xF4000000])

    def test_li_and_labels(self):
        words = words_of("li r5, 0x12345678\nhere: .word here, 7", 0x1000)
        self.assertEqual(words, [0x94A01234, 0x8CA55678, 0x1008, 7])

    def test_keyword_labels(self):
        words = words_of("pass: nop\nj pass\nnot.a$: j not.a$", 0x40)
        self.assertEqual(words, [0xF4000000, 0xE7FFFFFF, 0xE4000000])

    def test_align_fills_code_with_nops(self):
        words = words_of("nop\n.align 16\nadd r1, r2, r3")
        self.assertEqual(words, [0xF4000000] * 4 + [0x80221800])

    def test_hex_output(self):
        image = {0x100: 1, 0x104: 2, 0x200: 3}
        self.assertEqual(rdn_asm.hex_text(image), "@00000040\n00000001\n00000002\n@00000080\n00000003\n")

    def test_data_section(self):
        assembler, errors = rdn_asm.assemble_text(".data\n.org 0x80\nvalue: .word 5\n.text\nnop")
        self.assertEqual(errors, [])
        self.assertEqual(assembler.image("data"), {0x80: 5})
        self.assertEqual(assembler.symbols["value"], 0x80)


class Errors(unittest.TestCase):
    def fails(self, source):
        _, errors = rdn_asm.assemble_text(source)
        self.assertTrue(errors, source)

    def test_rejects(self):
        self.fails("add r1, r2, r3 || add r1, r2, r3 || add r4, r5, r6")
        self.fails("ldw r1, [p0] || ldw r2, [p1] || nop")
        self.fails("ldd r3, [p0]")
        self.fails("addi r1, r0, 40000")
        self.fails("frob r1")
        self.fails("j nowhere")
        self.fails("ldw r1, [p0+4096]")
        self.fails("nop || nop || nop || nop || nop")


if __name__ == "__main__":
    unittest.main()
