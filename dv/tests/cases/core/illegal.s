# =============================================================================
# illegal.s : illegal bundles, illegal syllables and traps
# =============================================================================
# Each faulting bundle is followed by the label that the handler returns to.
# The handler logs CAUSE, EPC, BADADDR and STATUS at 0x1000 + 16 x n.
# asm: no-check
    .include "common.inc"
    .text
    .org 0
start:
    li r1, handler
    mtsr evec, r1
    li r1, 0x1000
    movar p6, r1
    li r1, 0x3000
    movar p1, r1
    movar p0, r1
    addi r1, r0, 1
    ei

    # bundle rules
    li r29, n1
i1: addi r2, r0, 1 || addi r3, r0, 1 || addi r4, r0, 1
n1: li r29, n2
i2: ldw r2, [p0+0] || ldw r3, [p0+4] || ldw r4, [p0+8]
n2: li r29, n3
i3: nop || nop
n3: li r29, n4
i4: ldw r2, [p0+0] || ldw r3, [p0+4] || nop
n4: li r29, n5
i5: .word 0x04400001, 0x04600001, 0x04800001, 0x04A00001
n5: li r29, n6
i6: add r2, r1, r1 || add r2, r1, r1
n6: li r29, n7
i7: mac a1, r1, r1 || aclr a1
n7: li r29, n8
i8: ldw r2, [p1] += 4 || movar p1, r1
n8: li r29, n9
i9: addi r31, r0, 1 || call start
n9: li r29, n10
i10: ldd r2, [p0+0] || addi r3, r0, 1
n10: li r29, n11
i11: addi r2, r0, 1 || addi r3, r0, 1 || addi r4, r0, 1 || .syl 0x30000000

    # syllable rules
n11: li r29, n12
i12: .syl 0x30000000
n12: li r29, n13
i13: .syl 0x7C000000
n13: li r29, n14
i14: .syl 0x00000017
n14: li r29, n15
i15: .syl 0x18000000
n15: li r29, n16
i16: .syl 0x24000004
n16: li r29, n17
i17: .syl 0x2C000008
n17: li r29, n18
i18: .syl 0x4000C000
n18: li r29, n19
i19: .syl 0x44002000
n19: li r29, n20
i20: .syl 0x4060A000
n20: li r29, n21
i21: .syl 0x48000003
n21: li r29, n22
i22: .syl 0x6000C000
n22: li r29, n23
i23: .syl 0x6C000003
n23: li r29, n24
i24: .syl 0x71004001
n24: li r29, n25
i25: .syl 0x74000008
n25: li r29, n26
i26: .syl 0x740F0004
n26: li r29, n27
i27: .syl 0x78000005
n27: li r29, n28
i28: addi r5, r0, 9 || trap 0x123
n28: addi r6, r0, 6
    li r30, TB_DONE
    movar p7, r30
    stw r0, [p7+0]
halt:
    j halt

handler:
    mfsr r10, cause
    mfsr r11, epc
    mfsr r12, badaddr
    mfsr r13, status
    stw r10, [p6] += 4
    stw r11, [p6] += 4
    stw r12, [p6] += 4
    stw r13, [p6] += 4
    addi r28, r28, 1
    jr r29

# expect exc bundle at i1
# expect exc bundle at i2
# expect exc bundle at i3
# expect exc bundle at i4
# expect exc bundle at i5
# expect exc bundle at i6
# expect exc bundle at i7
# expect exc bundle at i8
# expect exc bundle at i9
# expect exc bundle at i10
# expect exc bundle at i11
# expect exc illegal at i12
# expect exc illegal at i13
# expect exc illegal at i14
# expect exc illegal at i15
# expect exc illegal at i16
# expect exc illegal at i17
# expect exc illegal at i18
# expect exc illegal at i19
# expect exc illegal at i20
# expect exc illegal at i21
# expect exc illegal at i22
# expect exc illegal at i23
# expect exc illegal at i24
# expect exc illegal at i25
# expect exc illegal at i26
# expect exc illegal at i27
# expect exc trap at i28
# expect r28 = 28
# expect r2 = 0
# expect r3 = 0
# expect r4 = 0
# expect r5 = 0
# expect r6 = 6
# expect r31 = 0
# expect a1 = 0
# expect p1 = 0x3000
# expect mem 0x1000 = 2
# expect mem 0x1004 = i1
# expect mem 0x1008 = i1
# expect mem 0x100C = 2
# expect mem 0x1010 = 2
# expect mem 0x1014 = i2
# expect mem 0x101C = 0
# expect mem 0x1040 = 2
# expect mem 0x1044 = i5
# expect mem 0x10B0 = 1
# expect mem 0x10B4 = i12
# expect mem 0x10B8 = i12
# expect mem 0x11B0 = 9
# expect mem 0x11B4 = i28
# expect mem 0x11B8 = 0x123
