#!/usr/bin/env python3
# =============================================================================
# test_iss.py : hand-checked programs for the instruction-set simulator
# =============================================================================

import os
import re
import subprocess
import sys
import tempfile
import unittest

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "asm"))
import rdn_asm  # noqa: E402

BUILD = os.environ.get("ISS_BUILD", os.path.join(ROOT, "build", "iss"))
ISS = os.path.join(BUILD, "rdn_iss")

# Handler used by the exception cases: saves the cause registers, then ends.
HANDLER = """
.org 0x800
handler:
    mfsr r20, cause
    mfsr r21, epc
    mfsr r22, badaddr
    mfsr r23, status
    trap 0xFF0
"""

PRELUDE = """
.org 0
    li r30, handler
    mtsr evec, r30
"""

M72 = (1 << 72) - 1


def neg72(value):
    return (-value) & M72


# =============================================================================
# Cases: (name, program, expected values)
# =============================================================================
CASES = [
    # ALU
    ("add_sub_sat", """
        li r1, 0x7FFFFFFF
        addi r2, r0, 1
        add r3, r1, r2 || adds r4, r1, r2
        li r5, 0x80000000
        sub r6, r5, r2 || subs r7, r5, r2
     """, {"r3": 0x80000000, "r4": 0x7FFFFFFF, "r6": 0x7FFFFFFF, "r7": 0x80000000}),
    ("logic", """
        li r1, 0xF0F01234
        li r2, 0x0FF0FF00
        and r3, r1, r2 || or r4, r1, r2
        xor r5, r1, r2 || andn r6, r1, r2
     """, {"r3": 0x00F01200, "r4": 0xFFF0FF34, "r5": 0xFF00ED34, "r6": 0xF0000034}),
    ("shift_register", """
        li r1, 0x80000001
        addi r2, r0, 33
        sll r3, r1, r2 || srl r4, r1, r2
        sra r5, r1, r2
        li r6, 0x40000000
        li r7, 0xC0000000
        slls r8, r6, r2 || slls r9, r7, r2
        addi r2, r0, 2
        slls r10, r7, r2
     """, {"r3": 2, "r4": 0x40000000, "r5": 0xC0000000, "r8": 0x7FFFFFFF,
           "r9": 0x80000000, "r10": 0x80000000}),
    ("shift_immediate", """
        li r1, 0x80000001
        srai r2, r1, 31 || srli r3, r1, 31
        slli r4, r1, 31 || sllsi r5, r1, 0
        addi r6, r0, 1
        sllsi r7, r6, 31 || sllsi r8, r6, 30
     """, {"r2": 0xFFFFFFFF, "r3": 1, "r4": 0x80000000, "r5": 0x80000001,
           "r7": 0x7FFFFFFF, "r8": 0x40000000}),
    ("min_max", """
        addi r1, r0, -5 || addi r2, r0, 3
        min r3, r1, r2 || max r4, r1, r2
        minu r5, r1, r2 || maxu r6, r1, r2
     """, {"r3": 0xFFFFFFFB, "r4": 3, "r5": 3, "r6": 0xFFFFFFFB}),
    ("abs_negs_cls", """
        li r1, 0x80000000
        addi r2, r0, -7 || addi r3, r0, 5
        abs r4, r1 || abs r5, r2
        negs r6, r1 || negs r7, r3
        addi r8, r0, -1 || addi r9, r0, 1
        cls r10, r0 || cls r11, r8
        cls r12, r9 || cls r13, r1
        lui r14, 0xFFFF || lui r15, 0x4000
        cls r16, r14 || cls r17, r15
     """, {"r4": 0x7FFFFFFF, "r5": 7, "r6": 0x7FFFFFFF, "r7": 0xFFFFFFFB,
           "r10": 31, "r11": 31, "r12": 30, "r13": 0, "r16": 15, "r17": 0}),
    ("compare", """
        addi r1, r0, -1 || addi r2, r0, 1
        slt r3, r1, r2 || sltu r4, r1, r2
        seq r5, r1, r1 || sne r6, r1, r2
        seq r7, r1, r2 || sne r8, r2, r2
     """, {"r3": 1, "r4": 0, "r5": 1, "r6": 1, "r7": 0, "r8": 0}),
    ("immediates", """
        addi r1, r0, -32768
        andi r2, r1, 0xFFFF || ori r3, r0, 0x8000
        xori r4, r1, 0xFFFF || lui r5, 0xABCD
        slti r6, r1, -1 || sltiu r7, r1, -1
        sltiu r8, r0, 0 || slti r9, r0, -1
     """, {"r1": 0xFFFF8000, "r2": 0x8000, "r3": 0x8000, "r4": 0xFFFF7FFF,
           "r5": 0xABCD0000, "r6": 1, "r7": 1, "r8": 0, "r9": 0}),
    ("wait_and_barrier", """
        addi r1, r0, 3
        barrier || addi r2, r1, 1
        wait || addi r3, r2, 1
     """, {"r2": 4, "r3": 5}),
    ("r0_stays_zero", """
        addi r0, r0, 5
        add r1, r0, r0
     """, {"r0": 0, "r1": 0}),
    ("bundle_reads_before_writes", """
        addi r1, r0, 11 || addi r2, r0, 22
        add r1, r2, r0 || add r2, r1, r0
     """, {"r1": 22, "r2": 11}),

    # multiply
    ("multiply", """
        addi r1, r0, -1
        mul r2, r1, r1 || mulh r3, r1, r1
        mulhu r4, r1, r1
        li r5, 0x80000000
        li r6, 0x40000000
        mulq r7, r5, r5 || mulq r8, r6, r6
        mulq r9, r5, r6
        li r10, 0x12345678
        addi r11, r0, 0x100
        mul r12, r10, r11 || mulhu r13, r10, r11
     """, {"r2": 1, "r3": 0, "r4": 0xFFFFFFFE, "r7": 0x7FFFFFFF, "r8": 0x20000000,
           "r9": 0xC0000000, "r12": 0x34567800, "r13": 0x12}),

    # multiply-accumulate
    ("mac_basic", """
        addi r1, r0, 3 || addi r2, r0, -4
        mac a0, r1, r2
        mac a1, r1, r2 || mac a2, r2, r2
        mac.sub a1, r1, r2
        mac.set.sub.frac a6, r1, r2
     """, {"a0": neg72(12), "a1": 0, "a2": 16, "a6": 24}),
    ("mac_frac_sat", """
        li r3, 0x80000000
        mac.set.frac a1, r3, r3
        mac a1, r3, r3
        mac.set.frac.sat a2, r3, r3
        aclr a3 || addi r9, r0, 0x80
        asetg a3, r9
        mac.sat a3, r0, r0
     """, {"a1": 0xC000000000000000, "a2": 0x7FFFFFFFFFFFFFFF,
           "a3": neg72(1 << 63)}),
    ("mac_unsigned_dual", """
        addi r4, r0, -1
        mac.set.uns a3, r4, r4
        li r5, 0x0002FFFF
        li r6, 0x00030004
        mac.set.dual a4, r5, r6 || mac.set.dual.uns a5, r5, r6
     """, {"a3": 0xFFFFFFFE00000001, "a4": 2, "a5": 0x40002}),
    ("acc_moves_and_wrap", """
        li r7, 0x11111111
        li r8, 0x22222222
        addi r9, r0, 0x1FF
        asetlo a7, r7
        asethi a7, r8
        asetg a7, r9
        amovg r10, a7 || amovhi r11, a7
        amovlo r12, a7
        addi r1, r0, -1 || addi r2, r0, 0x7F
        asetlo a6, r1
        asethi a6, r1
        asetg a6, r2
        addi r13, r0, 1
        mac a6, r13, r13
        amovg r14, a6
     """, {"a7": 0xFF2222222211111111, "r10": 0xFFFFFFFF, "r11": 0x22222222,
           "r12": 0x11111111, "a6": 0x80 << 64, "r14": 0xFFFFFF80}),
    ("aext", """
        li r3, 0x80000000
        mac.set.frac a1, r3, r3
        mac a1, r3, r3
        aext r1, a1, 32 || aext.sat r2, a1, 32
        addi r4, r0, 384 || addi r5, r0, -384
        addi r6, r0, 1
        mac.set a2, r4, r6 || mac.set a3, r5, r6
        aext r7, a2, 8 || aext.rnd r8, a2, 8
        aext r9, a3, 8 || aext.rnd r10, a3, 8
        aext.rnd r11, a2, 0
        mac.set.frac.sub a4, r3, r3
        aext.sat r12, a4, 0 || aext.sat r13, a4, 63
        aext r14, a4, 63
     """, {"r1": 0xC0000000, "r2": 0x7FFFFFFF, "r7": 1, "r8": 2, "r9": 0xFFFFFFFE,
           "r10": 0xFFFFFFFF, "r11": 384, "r12": 0x80000000, "r13": 0xFFFFFFFF,
           "r14": 0xFFFFFFFF}),

    # loads and stores
    ("load_store_sizes", """
        li r1, 0x11223344
        li r2, 0x8899AABB
        addi r3, r0, 0x100
        movar p1, r3
        stw r1, [p1] || stw r2, [p1+4]
        ldw r4, [p1] || ldb r5, [p1+4]
        ldbu r6, [p1+4] || ldh r7, [p1+6]
        ldhu r8, [p1+2] || ldd r10, [p1]
        stb r1, [p1+9] || sth r1, [p1+10]
        std r10, [p1+16]
        stb r1, [p1+8]
     """, {"r4": 0x11223344, "r5": 0xFFFFFFBB, "r6": 0xBB, "r7": 0xFFFF8899,
           "r8": 0x1122, "r10": 0x11223344, "r11": 0x8899AABB,
           "m00108": 0x33444444, "m00110": 0x11223344, "m00114": 0x8899AABB}),
    ("post_increment", """
        addi r3, r0, 0x100
        movar p1, r3
        addi r1, r0, 7 || addi r2, r0, 9
        stw r1, [p1] += 4
        stw r2, [p1] += -4
        ldw r4, [p1] += 4 || ldw r5, [p1+4]
        ldw r6, [p1]
     """, {"p1": 0x104, "r4": 7, "r5": 9, "r6": 9, "m00100": 7, "m00104": 9}),
    ("circular", """
        addi r1, r0, 0x200 || addi r2, r0, 16
        addi r3, r0, 4 || addi r4, r0, 0x20C
        movar b0, r1 || movar l0, r2
        movar m0, r3 || movar p0, r4
        ldw r5, [p0] circ
        movra r6, p0
        addi r3, r0, -4
        movar m0, r3
        ldw r5, [p0] circ
        movra r7, p0
        ldw r5, [p0] circ
        movra r8, p0
     """, {"r6": 0x200, "r7": 0x20C, "r8": 0x208}),
    ("circular_disabled", """
        addi r1, r0, 0x200 || addi r3, r0, 4
        addi r4, r0, 0x20C
        movar b0, r1 || movar m0, r3
        movar p0, r4
        ldw r5, [p0] circ
     """, {"p0": 0x210}),
    ("bit_reversed", """
        addi r1, r0, 8
        movar m2, r1
        addi r2, r0, 0x11 || addi r3, r0, 0x22
        addi r4, r0, 0x33 || addi r5, r0, 0x44
        stw r2, [p2+0] || stw r3, [p2+4]
        stw r4, [p2+8] || stw r5, [p2+12]
        ldw r6, [p2] brev
        ldw r7, [p2] brev
        ldw r8, [p2] brev
        ldw r9, [p2] brev
     """, {"r6": 0x11, "r7": 0x33, "r8": 0x22, "r9": 0x44, "p2": 2}),
    ("address_registers", """
        addi r1, r0, 100
        movar p3, r1 || movar m3, r1
        aaddi p3, -8192 || aaddi m3, 8191
        movra r2, p3 || movra r3, m3
        movar l7, r1
        movra r4, l7
     """, {"r2": (100 - 8192) & 0xFFFFFFFF, "r3": 100 + 8191, "r4": 100}),

    # control transfer
    ("branches", """
        addi r1, r0, -1 || addi r2, r0, 1
        blt r1, r2, take1
        addi r10, r0, 1
    take1:
        bltu r1, r2, skip2
        addi r11, r0, 1
    skip2:
        beq r1, r1, take3
        addi r12, r0, 1
    take3:
        bne r1, r1, skip4
        addi r13, r0, 1
    skip4:
        bge r2, r1, take5
        addi r14, r0, 1
    take5:
        bgeu r2, r1, skip6
        addi r15, r0, 1
    skip6:
     """, {"r10": 0, "r11": 1, "r12": 0, "r13": 1, "r14": 0, "r15": 1}),
    ("jumps_and_calls", """
        j over
        addi r1, r0, 1
    over:
        call function
    back:
        li r5, target
        jr r5
        addi r2, r0, 1
    target:
        li r6, function2 + 3
        callr r6
    back2:
        j done
    function:
        mov_marker: addi r3, r0, 7 || add r7, r31, r0
        jr r31
    function2:
        addi r4, r0, 9 || add r8, r31, r0
        jr r31
    done:
     """, {"r1": 0, "r2": 0, "r3": 7, "r4": 9, "r7": "back", "r8": "back2"}),

    # zero-overhead loops
    ("loop_single", """
        loop 0, 3, end
    body:
        addi r6, r6, 1
    end:
        addi r7, r0, 1
     """, {"r6": 3, "r7": 1, "sr10": 0, "sr8": "body", "sr9": "end"}),
    ("loop_zero_count", """
        loop 0, 0, end
        addi r6, r6, 1
    end:
     """, {"r6": 0, "sr10": 0}),
    ("loop_register_count", """
        addi r9, r0, 5
        loop 0, r9, end
        addi r6, r6, 2
        addi r7, r7, 1
    end:
     """, {"r6": 10, "r7": 5}),
    ("loop_nested", """
        loop 1, 3, outer_end
        loop 0, 4, inner_end
        addi r1, r1, 1
    inner_end:
        addi r2, r2, 1
    outer_end:
     """, {"r1": 12, "r2": 3, "sr10": 0, "sr13": 0}),
    ("loop_shared_end", """
        loop 1, 2, end
        loop 0, 3, end
        addi r1, r1, 1
    end:
        addi r2, r2, 1
     """, {"r1": 6, "r2": 1, "sr13": 0}),
    ("loop_branch_inside", """
        loop 0, 4, end
        addi r1, r1, 1
        beq r0, r0, end
        addi r2, r2, 1
    end:
        addi r3, r3, 1
     """, {"r1": 1, "r2": 0, "r3": 1, "sr10": 4}),
    ("loop_not_taken_branch", """
        loop 0, 4, end
        addi r1, r1, 1
        bne r0, r0, end
    end:
     """, {"r1": 4, "sr10": 0}),

    # system registers
    ("system_registers", """
        mfsr r1, id
        addi r2, r0, 0x55
        mtsr badaddr, r2
        mfsr r3, badaddr
        addi r4, r0, -1
        mtsr status, r4
        mfsr r5, status
        mtsr cause, r4
        mfsr r6, cause
        mtsr id, r4
        mfsr r7, id
        di
        mfsr r8, status
        ei
        mfsr r9, status
     """, {"r1": 0, "r3": 0x55, "r5": 3, "r6": 0x1F, "r7": 0, "r8": 2, "r9": 3}),
    ("counters", """
        mtsr bundles, r0
        addi r1, r0, 2
        mac a0, r1, r1 || mac a1, r1, r1
        mac a0, r1, r1
        mfsr r2, bundles
        mfsr r3, macs
     """, {"r2": 3, "r3": 3}),

    # divide and square root
    ("divide", """
        addi r1, r0, 7 || addi r2, r0, -2
        div r3, r1, r2
        rem r4, r1, r2
        addi r5, r0, -7 || addi r6, r0, 2
        rem r7, r5, r6
        div r8, r5, r6
        addi r9, r0, -1
        divu r10, r9, r6
        remu r11, r9, r6
     """, {"r3": 0xFFFFFFFD, "r4": 1, "r7": 0xFFFFFFFF, "r8": 0xFFFFFFFD,
           "r10": 0x7FFFFFFF, "r11": 1}),
    ("divide_corners", """
        addi r1, r0, 1234
        div r2, r1, r0
        divu r3, r1, r0
        rem r4, r1, r0
        remu r5, r1, r0
        li r6, 0x80000000
        addi r7, r0, -1
        div r8, r6, r7
        rem r9, r6, r7
        divu r10, r6, r7
     """, {"r2": 0xFFFFFFFF, "r3": 0xFFFFFFFF, "r4": 1234, "r5": 1234,
           "r8": 0x80000000, "r9": 0, "r10": 0}),
    ("square_root", """
        addi r1, r0, 1 || addi r2, r0, 2
        sqrt r3, r1
        sqrt r4, r2
        addi r5, r0, -1
        sqrt r6, r5
        sqrt r7, r0
        addi r8, r0, 4
        sqrt r9, r8
     """, {"r3": 0x10000, "r4": 0x16A09, "r6": 0xFFFFFFFF, "r7": 0, "r9": 0x20000}),
]

EXCEPTIONS = [
    ("illegal_opcode", """
        addi r1, r0, 1
        ei
    fault:
        .syl 0x3C000000 || addi r1, r0, 2
     """, {"r20": 1, "r21": "fault", "r22": "fault", "r23": 2, "r1": 1}),
    ("illegal_alu_func", """
    fault:
        .syl 0x00000017
     """, {"r20": 1, "r21": "fault"}),
    ("illegal_shift_func", """
    fault:
        .syl 0x18000000
     """, {"r20": 1}),
    ("illegal_store_size", """
    fault:
        .syl 0x44002000
     """, {"r20": 1}),
    ("illegal_odd_pair", """
    fault:
        .syl 0x4020A000
     """, {"r20": 1}),
    ("illegal_sysreg", """
    fault:
        mfsr r1, sr15
     """, {"r20": 1, "r1": 0}),
    ("illegal_loop_end", """
    fault:
        .syl 0x71001001
     """, {"r20": 1}),
    ("illegal_branch_cond", """
    fault:
        .syl 0x6000C000
     """, {"r20": 1}),
    ("bundle_three_alu", """
    fault:
        .syl 0x04200001 || .syl 0x04400001 || addi r3, r0, 1
     """, {"r20": 2, "r22": "fault", "r3": 0}),
    ("bundle_ls_and_ctrl", """
    fault:
        ldw r1, [p0] || ldw r2, [p0+4] || .syl 0x74000000
     """, {"r20": 2}),
    ("bundle_same_gpr", """
    fault:
        .syl 0x04200001 || addi r1, r0, 2
     """, {"r20": 2, "r1": 0}),
    ("bundle_same_p_post", """
    fault:
        ldw r1, [p0] += 4 || .syl 0x48000002
     """, {"r20": 2}),
    ("bundle_pair_overlap", """
    fault:
        ldd r2, [p0] || .syl 0x04600001
     """, {"r20": 2}),
    ("bundle_call_r31", """
    fault:
        .syl 0x07E00001 || call fault
     """, {"r20": 2}),
    ("bundle_no_stop", """
    fault:
        .word 0x04200001, 0x04400001, 0x40600000, 0x44000000
     """, {"r20": 2}),
    ("bundle_over_illegal", """
    fault:
        .syl 0x3C000000 || .syl 0x04200001 || .syl 0x04400001 || addi r3, r0, 1
     """, {"r20": 2}),
    ("illegal_counts_no_class", """
    fault:
        .syl 0x00000017 || addi r1, r0, 1 || addi r2, r0, 1
     """, {"r20": 1, "r1": 0}),
    ("trap_code", """
    fault:
        trap 0x123
     """, {"r20": 9, "r22": 0x123, "r21": "fault"}),
    ("misaligned", """
        addi r1, r0, 0x40
        movar p0, r1
    fault:
        ldw r2, [p0+2] || addi r3, r0, 1
     """, {"r20": 5, "r22": 0x42, "r3": 0}),
    ("misaligned_double", """
        addi r1, r0, 0x44
        movar p0, r1
    fault:
        std r2, [p0]
     """, {"r20": 5, "r22": 0x44}),
    ("access_fault", """
        li r1, 0x40000
        movar p0, r1
    fault:
        ldw r2, [p0]
     """, {"r20": 6, "r22": 0x40000}),
    ("access_mmio_size", """
        li r1, 0x40000010
        movar p0, r1
    fault:
        ldh r2, [p0]
     """, {"r20": 6, "r22": 0x40000010}),
    ("access_second_mmio", """
        li r1, 0x40000010
        movar p0, r1
    fault:
        ldw r2, [p0] || ldw r3, [p0+4]
     """, {"r20": 6, "r22": 0x40000014}),
    ("priority_trap_over_access", """
        li r1, 0x50000000
        movar p0, r1
    fault:
        ldw r2, [p0] || trap 0x5
     """, {"r20": 9, "r22": 5}),
    ("priority_slot_order", """
        li r1, 0x50000000
        movar p0, r1
        addi r1, r0, 0x42
        movar p1, r1
    fault:
        ldw r2, [p0] || ldw r4, [p1]
     """, {"r20": 5, "r22": 0x42}),
    ("priority_lower_slot", """
        addi r1, r0, 0x46
        movar p0, r1
        addi r1, r0, 0x42
        movar p1, r1
    fault:
        ldw r2, [p0] || ldw r4, [p1]
     """, {"r20": 5, "r22": 0x46}),
    ("mmio_error", """
        li r1, 0x4000FFFC
        movar p0, r1
    fault:
        ldw r2, [p0] || addi r3, r0, 1
     """, {"r20": 8, "r22": 0x4000FFFC, "r3": 0}),
    ("mmio_round_trip", """
        li r1, 0x40000020
        movar p0, r1
        li r2, 0xCAFE
        stw r2, [p0]
        ldw r3, [p0]
     """, {"r3": 0xCAFE}),
]

RETURN_CASE = ("reti_returns", """
        li r30, h2
        mtsr evec, r30
        ei
    fault:
        trap 0x7
        addi r2, r0, 1
        j done
    h2:
        mfsr r3, status
        mfsr r4, epc
        addi r4, r4, 7
        mtsr epc, r4
        reti
    done:
        mfsr r5, status
     """, {"r2": 1, "r3": 2, "r5": 3})


# =============================================================================
# Runner
# =============================================================================

def build_iss():
    os.makedirs(BUILD, exist_ok=True)
    sources = [os.path.join(HERE, name) for name in ("rdn_iss.c", "rdn_iss_main.c")]
    subprocess.check_call(["cc", "-std=c99", "-O2", "-Wall", "-Wextra", "-pedantic", "-Werror",
                           "-o", ISS] + sources)


def run_program(source, expected, extra=()):
    program = PRELUDE + source + "\n    trap 0xFF0\n" + HANDLER
    assembler, errors = rdn_asm.assemble_text(program)
    if errors:
        raise AssertionError("assembly: " + "; ".join(errors))
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "prog.hex")
        with open(path, "w") as handle:
            handle.write(rdn_asm.hex_text(assembler.image("text")))
        command = [ISS, "--dump", "--max", "10000"] + list(extra)
        for key in expected:
            if key.startswith("m"):
                command += ["--dmem", "0x" + key[1:]]
        command.append(path)
        result = subprocess.run(command, capture_output=True, text=True)
    state = {}
    for line in result.stdout.splitlines():
        match = re.fullmatch(r"(\w+) ([0-9a-f]+)", line)
        if match:
            state[match.group(1)] = int(match.group(2), 16)
    return result, state, assembler.symbols


class Programs(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        build_iss()

    def check(self, name, source, expected, extra=()):
        result, state, symbols = run_program(source, expected, extra)
        self.assertIn("end pass", result.stdout, name + "\n" + result.stdout[-400:])
        for key, value in expected.items():
            if isinstance(value, str):
                value = symbols[value.lower()]
            self.assertIn(key, state, "%s: %s not dumped" % (name, key))
            self.assertEqual(state[key], value, "%s: %s is 0x%x, expected 0x%x" % (name, key, state[key], value))

    def test_instructions(self):
        for name, source, expected in CASES:
            with self.subTest(name=name):
                self.check(name, source, expected)

    def test_exceptions(self):
        for name, source, expected in EXCEPTIONS:
            with self.subTest(name=name):
                self.check(name, source, expected)

    def test_reti(self):
        name, source, expected = RETURN_CASE
        self.check(name, source, expected)

    def test_forced_faults(self):
        # bundle 5 (after the three-bundle prelude) is the load
        source = """
            addi r1, r0, 0x40
            movar p0, r1
        fault:
            ldw r2, [p0+8] || addi r3, r0, 1
        """
        result, state, symbols = run_program(source, {}, ["--force", "5,7"])
        self.assertEqual((state["r20"], state["r22"], state["r3"]), (7, 0x48, 0))
        result, state, symbols = run_program(source, {}, ["--force", "5,3"])
        self.assertEqual((state["r20"], state["r22"]), (3, symbols["fault"]))
        # a data check on a bundle without a load is not raised
        result, state, symbols = run_program(source, {}, ["--force", "4,7"])
        self.assertEqual((state["r20"], state["r3"]), (0, 1))

    def test_code_faults(self):
        # the first two uses of the region end in a bus error, the third runs
        source = """
            li r30, retry
            mtsr evec, r30
            addi r2, r0, 5
        fault:
            addi r3, r2, 1 || addi r4, r0, 7
            addi r5, r3, 1
            j done
        retry:
            addi r6, r6, 1
            mfsr r20, cause
            mfsr r22, badaddr
            reti
        done:
        """
        result, state, symbols = run_program(source, {}, [])
        region = "%d,4,3,2" % (symbols["fault"] + 4)
        result, state, symbols = run_program(source, {}, ["--code-fault", region])
        self.assertIn("end pass", result.stdout)
        self.assertEqual((state["r6"], state["r20"], state["r5"]), (2, 3, 7))
        # the bundle whose second syllable lies in the region reports its own PC
        self.assertEqual(state["r22"], symbols["fault"])
        # a poisoned region raises cause 4 once
        region = "%d,8,4,1" % symbols["fault"]
        result, state, symbols = run_program(source, {}, ["--code-fault", region])
        self.assertEqual((state["r6"], state["r20"], state["r5"]), (1, 4, 7))

    def test_poisoned_data(self):
        # a load and a partial store raise cause 7 at the EA; a 64-bit store
        # heals the word and the retried load then reads it
        source = """
            li r30, heal
            mtsr evec, r30
            addi r1, r0, 0x100
            movar p0, r1
            addi r8, r0, 0x55
            ldw r2, [p0+4]
            sth r8, [p0+2]
            ldw r3, [p0+12]
            j done
        heal:
            addi r6, r6, 1
            mfsr r20, cause
            mfsr r22, badaddr
            mfsr r21, epc
            movar p1, r22
            aaddi p1, -4
            add r10, r6, r0 || addi r11, r0, 0
            std r10, [p1]
            reti
        done:
            ldw r12, [p0]
        """
        result, state, symbols = run_program(source, {}, ["--poison", "0x100", "--poison", "0x108"])
        self.assertIn("end pass", result.stdout)
        # the load at 0x104 faults first, then nothing; the partial store hits
        # the healed word; the load at 0x10C faults once
        self.assertEqual((state["r6"], state["r20"], state["r22"]), (2, 7, 0x10C))
        self.assertEqual(state["r2"], 0)
        self.assertEqual(state["r3"], 0)
        self.assertEqual(state["r12"], 0x00550001)

    def test_interrupt(self):
        source = """
            ei
            addi r1, r0, 1
            addi r2, r0, 2
            addi r3, r0, 3
        """
        # interrupt before the fifth bundle (addi r2): EPC is its address
        result, state, symbols = run_program(source, {}, ["--irq-at", "5"])
        self.assertIn("end pass", result.stdout)
        self.assertEqual(state["r20"], 16)
        self.assertEqual(state["r21"], 0x14)
        self.assertEqual(state["r1"], 1)
        self.assertEqual(state["r2"], 0)
        self.assertEqual(state["r23"], 2)


if __name__ == "__main__":
    unittest.main()
