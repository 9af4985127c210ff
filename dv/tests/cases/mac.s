// =============================================================================
// mac.s : multiply, MAC flags, accumulator moves and MAC chains
// =============================================================================
.include "rdn_test.inc"

.org 0
    li r1, handler
    mtsr evec, r1

    li r1, 0x7FFFFFFF
    li r2, 0x80000000
    addi r3, r0, -1 || addi r4, r0, 3
    li r5, 0x12345678
    li r6, 0x8000FFFF
    li r7, 0x7FFF8000

// multiply to a register
    mul r8, r5, r4 || mulh r9, r5, r3
    mulhu r10, r3, r3 || mulq r11, r2, r2
    mulq r12, r1, r2 || mulh r13, r2, r2
    mulhu r14, r5, r5 || mul r15, r2, r3

// every flag combination into a0 and a1
    mac.set a0, r5, r4 || mac.set.uns a1, r3, r3
    mac.sub a0, r1, r2 || mac.frac a1, r2, r2
    mac.sat a0, r2, r1 || mac.sub.frac a1, r5, r5
    mac.dual a0, r6, r7 || mac.dual.uns a1, r6, r7
    mac.dual.frac a0, r6, r6 || mac.dual.sub a1, r7, r7
    mac.set.dual.sat a2, r6, r6 || mac.set.frac.sub a3, r2, r2
    mac.uns.frac a2, r3, r3 || mac.uns.sub a3, r3, r3
    mac.sat.uns a2, r3, r3 || mac.set.sat.frac.sub a4, r2, r2
    mac.set.sat.frac.sub.dual.uns a5, r6, r7 || mac.set.frac.dual a6, r2, r2

// saturation at both ends of the 64-bit range
    li r8, 0x7FFFFFFF
    mac.set.frac a7, r2, r2
    mac.sat a7, r8, r8
    mac.set.frac.sub a7, r2, r2
    mac.sat.sub a7, r8, r8
    mac.sub a7, r8, r8

// wrap of the 72-bit accumulator
    addi r9, r0, 0x7F || addi r10, r0, -1
    asetlo a6, r10
    asethi a6, r10
    asetg a6, r9
    addi r11, r0, 1
    mac a6, r11, r11
    amovg r12, a6 || amovhi r13, a6
    amovlo r14, a6

// moves and extraction
    aclr a5 || asetlo a4, r5
    asethi a4, r6
    asetg a4, r10
    amovlo r15, a4 || amovhi r16, a4
    amovg r17, a4 || aext r18, a4, 0
    aext r19, a4, 16 || aext.rnd r20, a4, 16
    aext.sat r21, a4, 8 || aext.rnd.sat r22, a4, 63
    aext r23, a4, 63 || aext.rnd r24, a4, 1

// back-to-back MACs into one accumulator, then read right away
    li r1, 1000
    addi r2, r0, -7
    mac.set a0, r1, r2 || mac.set a1, r2, r2
    mac a0, r1, r2 || mac a1, r2, r2
    mac a0, r1, r2 || mac a1, r2, r2
    mac a0, r1, r2 || mac a1, r2, r2
    mac a0, r1, r2 || mac a1, r2, r2
    aext r3, a0, 0 || aext r4, a1, 0
    add r5, r3, r4

// MAC operands straight from an ALU and a multiply
    addi r6, r0, 12
    add r7, r6, r6
    mac.set a2, r6, r7
    mul r8, r7, r7
    mac a2, r8, r6
    amovlo r9, a2
    mul r10, r9, r9 || add r11, r9, r9
    mac a2, r10, r11
    amovlo r12, a2 || amovhi r13, a2

    trap TEST_PASS

.include "rdn_handler.inc"
