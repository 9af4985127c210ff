// =============================================================================
// ldst.s : load and store sizes and every addressing mode
// =============================================================================
.include "rdn_test.inc"

.org 0
    li r1, handler
    mtsr evec, r1

// clear the data area first, so that partial stores merge into known words
    li r26, 0x1000
    li r27, 0x2200
    call clear_dmem

// buffer of known words at 0x1000
    li r1, 0x1000
    movar p0, r1 || movar p1, r1
    li r2, 0x8899AABB
    li r3, 0x11223344
    stw r2, [p0] += 4 || stw r3, [p1+4]
    li r4, 0xF0E0D0C0
    stw r3, [p0] += 4 || stw r4, [p1+12]
    stb r2, [p1+16] || stb r3, [p1+17]
    sth r4, [p1+18] || sth r2, [p1+20]
    sth r3, [p1+22]
    std r2, [p1+24] || std r2, [p1+32]

// loads of every size and sign
    ldb r5, [p1] || ldbu r6, [p1+1]
    ldh r7, [p1+2] || ldhu r8, [p1+6]
    ldw r9, [p1+4] || ldd r10, [p1+8]
    ldb r12, [p1+19] || ldh r13, [p1+20]
    ldd r14, [p1+24] || ldw r16, [p1+28]

// store then load at once, same word and partial overlap
    li r17, 0x5A5A5A5A
    stw r17, [p1+40]
    ldw r18, [p1+40]
    stb r17, [p1+44] || ldw r19, [p1+40]
    ldw r20, [p1+44]
    sth r2, [p1+46]
    ldd r20, [p1+40]

// two loads to one bank, and two stores in one bundle
    ldw r22, [p1] || ldw r23, [p1+64]
    stw r22, [p1+128] || stw r23, [p1+192]
    ldw r24, [p1+128] || ldw r26, [p1+192]

// negative offsets and post-increment in both directions
    li r1, 0x1040
    movar p2, r1
    ldw r5, [p2-4] || ldw r6, [p2-64]
    ldw r7, [p2] += -8 || ldw r8, [p1] += 8
    ldw r9, [p2] += -8 || ldw r10, [p1] += 8
    stw r9, [p2] += 16 || stw r10, [p1] += -8
    movra r11, p2 || movra r12, p1

// circular buffer of 16 bytes at 0x2000, stepping up
    li r1, 0x2000
    addi r2, r0, 16 || addi r3, r0, 4
    movar b3, r1 || movar l3, r2
    movar m3, r3 || movar p3, r1
    addi r4, r0, 0x11 || addi r5, r0, 0x22
    stw r4, [p3] circ
    stw r5, [p3] circ
    stw r4, [p3] circ
    stw r5, [p3] circ
    stw r3, [p3] circ
    ldw r6, [p3] circ
    ldw r7, [p3] circ
    ldw r8, [p3] circ
    ldw r9, [p3] circ
    ldw r10, [p3] circ
    movra r11, p3

// and stepping down, with an 8-byte step on pairs
    addi r3, r0, -4
    movar m3, r3
    ldw r6, [p3] circ
    ldw r7, [p3] circ
    ldw r8, [p3] circ
    ldw r9, [p3] circ
    ldw r10, [p3] circ
    movra r12, p3
    addi r3, r0, -8
    movar m3, r3 || movar p3, r1
    ldd r14, [p3] circ
    ldd r16, [p3] circ
    ldd r18, [p3] circ
    movra r13, p3
    addi r3, r0, 8
    movar m3, r3
    std r14, [p3] circ
    std r16, [p3] circ
    std r18, [p3] circ
    movra r13, p3

// circular on both LS slots in one bundle
    li r1, 0x2100
    addi r2, r0, 24 || addi r3, r0, 8
    movar b4, r1 || movar b5, r1
    movar l4, r2 || movar l5, r2
    movar m4, r3 || addi r4, r0, -8
    movar m5, r4 || movar p4, r1
    addi r6, r1, 16
    movar p5, r6
    std r2, [p4] circ || std r4, [p5] circ
    std r2, [p4] circ || std r4, [p5] circ
    std r2, [p4] circ || std r4, [p5] circ
    std r2, [p4] circ || std r4, [p5] circ
    movra r7, p4 || movra r8, p5

// bit-reversed walk of an 8-entry table of words
    li r1, 0x3000
    movar p6, r1
    addi r2, r0, 16
    movar m6, r2
    addi r3, r0, 1 || addi r4, r0, 2
    stw r3, [p6] brev
    stw r4, [p6] brev
    stw r3, [p6] brev
    stw r4, [p6] brev
    stw r3, [p6] brev
    stw r4, [p6] brev
    stw r3, [p6] brev
    stw r4, [p6] brev
    movra r5, p6
    movar p6, r1
    ldw r6, [p6] brev
    ldw r7, [p6] brev
    ldw r8, [p6] brev
    ldw r9, [p6] brev
    movra r10, p6

// address registers
    addi r1, r0, 1000
    movar p7, r1 || movar m7, r1
    aaddi p7, 8191 || aaddi m7, -8192
    aaddi p7, -1 || movar b7, r1
    movra r2, p7 || movra r3, m7
    movra r4, b7 || movra r5, l7
    movar l7, r1
    aaddi l7, 24
    movra r6, l7

// post-modify feeding the next load's address
    li r1, 0x1000
    movar p0, r1
    ldw r2, [p0] += 4
    ldw r3, [p0] += 4
    ldw r4, [p0] += 4
    aaddi p0, -12
    ldw r5, [p0]

    trap TEST_PASS

.include "rdn_handler.inc"
