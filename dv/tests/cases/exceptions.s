// =============================================================================
// exceptions.s : every cause the program can raise, priorities and RETI
// =============================================================================
.include "rdn_test.inc"

.org 0
    li r1, handler
    mtsr evec, r1
    li r26, 0x1000
    li r27, 0x100
    call clear_dmem
    ei

// illegal instruction: undefined opcode, function, size and register fields
    li r25, i1
    .syl 0x3C000000 || addi r2, r0, 1
i1: addi r3, r0, 1
    bne r20, r3, fail
    li r25, i2
    .syl 0x00000017
i2: li r25, i3
    .syl 0x18000000
i3: li r25, i4
    .syl 0x44002000
i4: li r25, i5
    .syl 0x4020A000
i5: li r25, i6
    mfsr r4, sr15
i6: li r25, i7
    mtsr sr31, r4
i7: li r25, i8
    .syl 0x71001001
i8: li r25, i9
    .syl 0x6000C000
i9: li r25, i10
    .syl 0x6C000003
i10: li r25, i11
    .syl 0x74000008
i11: li r25, i12
    .syl 0x78000005
i12: li r25, i13
    .syl 0x2C000008
i13: li r25, i14
    .syl 0x48000003
i14: li r25, i15
    .syl 0x24000004
i15: addi r3, r0, 1
    bne r20, r3, fail

// illegal bundle: slot counts, missing stop bit and double writes
    li r25, b1
    .syl 0x04200001 || .syl 0x04400001 || addi r5, r0, 1
b1: addi r3, r0, 2
    bne r20, r3, fail
    li r25, b2
    ldw r1, [p0] || ldw r2, [p0+4] || .syl 0x74000000
b2: li r25, b3
    nop || .syl 0x64000001
b3: li r25, b4
    .syl 0x04200001 || addi r1, r0, 2
b4: li r25, b5
    ldw r1, [p0] += 4 || .syl 0x48000002
b5: li r25, b6
    ldd r2, [p0] || .syl 0x04600001
b6: li r25, b7
    .syl 0x07E00001 || call b7
b7: li r25, b8
    mac a1, r1, r1 || .syl 0x2C800000
b8: li r25, b9
    .syl 0x3C000000 || .syl 0x04200001 || .syl 0x04400001 || addi r5, r0, 1
b9: li r25, b10
    .word 0x04200001, 0x04400001, 0x40600000, 0x44000000
b10: addi r3, r0, 2
    bne r20, r3, fail

// trap
    li r25, t1
    trap 0x5A5
t1: addi r3, r0, 9
    bne r20, r3, fail

// misaligned and out-of-range addresses
    li r1, 0x1001
    movar p1, r1
    li r25, a1
    ldh r2, [p1] || addi r5, r0, 7
a1: li r25, a2
    ldw r2, [p1+2]
a2: li r25, a3
    std r2, [p1+3]
a3: addi r3, r0, 5
    bne r20, r3, fail
    li r1, 0x40000
    movar p2, r1
    li r25, a4
    ldw r2, [p2]
a4:
    li r1, 0x40010000
    movar p3, r1
    li r25, a6
    ldw r2, [p3]
a6: li r1, MMIO_CTRL
    movar p4, r1
    li r25, a7
    ldb r2, [p4]
a7: li r25, a8
    std r2, [p4]
a8: li r25, a9
    ldw r2, [p4] || ldw r3, [p4+4]
a9: addi r3, r0, 6
    bne r20, r3, fail

// priorities: trap over address faults, misaligned over access fault,
// lowest slot among equal causes
    li r25, p1
    ldw r2, [p2] || trap 0x77
p1: addi r3, r0, 9
    bne r20, r3, fail
    li r25, p2
    ldw r2, [p2] || ldw r3, [p1+1]
p2: li r25, p3
    ldb r2, [p2] || ldw r3, [p3]
p3: li r25, p4
    .syl 0x3C000000 || trap 0x1
p4: li r25, p5
    ldw r2, [p1+1] || ldh r3, [p1]
p5:

// register-space error response from an absent window
    li r1, MMIO_ABSENT
    movar p5, r1
    li r25, m1
    ldw r2, [p5] || addi r5, r0, 9
m1: li r25, m2
    stw r2, [p5+4]
m2: addi r3, r0, 8
    bne r20, r3, fail

// STATUS across entry and RETI
    mfsr r6, status
    li r25, s1
    trap 0x1
s1: mfsr r7, status
    di
    li r25, s2
    trap 0x2
s2: mfsr r8, status

// exception entry leaves loop registers alone
    loop 1, 2, l_end
    li r25, l_after
    trap 0x3
l_after:
    mfsr r9, lc1
l_end:

    trap TEST_PASS
fail:
    trap TEST_FAIL

.include "rdn_handler.inc"
