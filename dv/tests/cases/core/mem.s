# =============================================================================
# mem.s : load and store sizes, address modes and forwarding
# =============================================================================
    .include "common.inc"
    .text
    .org 0
start:
    li r1, 0x3000
    movar p0, r1 || movar p2, r1
    movar b3, r1 || movar b4, r1
    movar p4, r1 || movar p6, r1
    li r1, 0x5000
    movar p1, r1
    addi r1, r0, 16
    movar l3, r1 || movar l4, r1
    movar m6, r1
    addi r1, r0, 8
    movar m3, r1
    addi r1, r0, -8
    movar m4, r1
    addi r1, r0, 4
    movar m5, r1
    li r1, 0x3008
    movar p3, r1
    li r1, 0x300C
    movar p5, r1

    # sizes and extension
    ldb r2, [p0+0] || ldbu r3, [p0+1]
    ldh r4, [p0+2] || ldhu r5, [p0+2]
    ldw r6, [p0+4]
    ldd r8, [p0+8]
    ldb r10, [p0+7] || ldh r11, [p0+14]

    # stores, then loads of what was stored
    li r1, 0xCAFEBABE
    stb r1, [p1+0]
    sth r1, [p1+2]
    stw r1, [p1+4]
    std r8, [p1+8]
    stw r6, [p1+16]
    ldw r12, [p1+16]
    stb r1, [p1+20]
    ldw r13, [p1+20]
    stw r1, [p1+24] || stb r0, [p1+25]

    # post-increment both ways
    ldw r14, [p2] += 4
    ldw r15, [p2] += -4

    # circular, with wrap at both ends and with l = 0
    ldw r16, [p3] circ
    ldw r17, [p3] circ
    ldw r18, [p4] circ
    ldw r19, [p5] circ

    # bit-reversed steps through eight words
    ldw r20, [p6] brev
    ldw r21, [p6] brev
    ldw r22, [p6] brev
    ldw r23, [p6] brev

    # address-register arithmetic and moves
    aaddi p2, 12
    movra r24, p2 || aaddi m3, -4
    movra r25, m3

    # two loads of one bank in a bundle
    ldw r26, [p0+0] || ldw r27, [p0+4]

    li r30, TB_DONE
    movar p7, r30
    stw r0, [p7+0]
halt:
    j halt

    .data
    .org 0x3000
    .word 0x8899AABB, 0x11223344, 0xF0E0D0C0, 0x7F6F5F4F
    .word 0x04040404, 0x05050505, 0x06060606, 0x07070707

# expect r2 = 0xFFFFFFBB
# expect r3 = 0xAA
# expect r4 = 0xFFFF8899
# expect r5 = 0x8899
# expect r6 = 0x11223344
# expect r8 = 0xF0E0D0C0
# expect r9 = 0x7F6F5F4F
# expect r10 = 0x11
# expect r11 = 0x7F6F
# expect r12 = 0x11223344
# expect r13 = 0xBE
# expect r14 = 0x8899AABB
# expect r15 = 0x11223344
# expect r16 = 0xF0E0D0C0
# expect r17 = 0x8899AABB
# expect r18 = 0x8899AABB
# expect r19 = 0x7F6F5F4F
# expect r20 = 0x8899AABB
# expect r21 = 0x04040404
# expect r22 = 0xF0E0D0C0
# expect r23 = 0x06060606
# expect r24 = 0x300C
# expect r25 = 4
# expect r26 = 0x8899AABB
# expect r27 = 0x11223344
# expect p3 = 0x3008
# expect p4 = 0x3008
# expect p5 = 0x3010
# expect p6 = 0x3004
# expect mem 0x5000 = 0xBABE00BE
# expect mem 0x5004 = 0xCAFEBABE
# expect mem 0x5008 = 0xF0E0D0C0
# expect mem 0x500C = 0x7F6F5F4F
# expect mem 0x5010 = 0x11223344
# expect mem 0x5014 = 0xBE
# expect mem 0x5018 = 0xCAFE00BE
