# =============================================================================
# timing.s : producer to consumer distances with cycle counts
# =============================================================================
# Each block reads CYCLE before and after a producer, d - 1 filler bundles
# and a consumer, and stores the difference and the consumer's result. With
# no stall the difference is d + 2; a result of latency L adds max(0, L - d).
# The body runs twice and the second pass, from the L1, is the one checked.
# inject quiet 0
    .include "common.inc"
    .text
    .org 0
start:
    li r29, 0x1000
    li r28, 0x2004
    li r27, 0x2000
    li r26, 0x2008
    addi r1, r0, 3
    addi r2, r0, 5
    loop 0, 2, pass_end
    movar p0, r29
    movar p1, r27
    movar p2, r27

    # 0: ALU, d = 1
    mfsr r10, cycle
    addi r3, r1, 10
    add r4, r3, r2
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 1: ALU, d = 2
    mfsr r10, cycle
    addi r3, r1, 10
    nop
    add r4, r3, r2
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 2: MUL, d = 1
    mfsr r10, cycle
    mul r3, r1, r2
    add r4, r3, r1
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 3: MUL, d = 2
    mfsr r10, cycle
    mul r3, r1, r2
    nop
    add r4, r3, r1
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 4: load, d = 1
    mfsr r10, cycle
    ldw r3, [p1+0]
    add r4, r3, r1
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 5: load, d = 2
    mfsr r10, cycle
    ldw r3, [p1+0]
    nop
    add r4, r3, r1
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 6: load, d = 3
    mfsr r10, cycle
    ldw r3, [p1+0]
    nop
    nop
    add r4, r3, r1
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 7: load, d = 4
    mfsr r10, cycle
    ldw r3, [p1+0]
    nop
    nop
    nop
    add r4, r3, r1
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 8: four MACs into one accumulator
    aclr a0
    mfsr r10, cycle
    mac a0, r1, r2
    mac a0, r1, r2
    mac a0, r1, r2
    mac a0, r1, r2
    mfsr r11, cycle
    sub r12, r11, r10
    amovlo r4, a0
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 9: MAC to AEXT, d = 1
    aclr a2
    mfsr r10, cycle
    mac a2, r1, r2
    aext r4, a2, 0
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 10: MAC to AEXT, d = 2
    aclr a2
    mfsr r10, cycle
    mac a2, r1, r2
    nop
    aext r4, a2, 0
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 11: MAC to AEXT, d = 4
    aclr a2
    mfsr r10, cycle
    mac a2, r1, r2
    nop
    nop
    nop
    aext r4, a2, 0
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 12: MAC to AEXT, d = 5
    aclr a2
    mfsr r10, cycle
    mac a2, r1, r2
    nop
    nop
    nop
    nop
    aext r4, a2, 0
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 13: post-modify chain
    mfsr r10, cycle
    ldw r4, [p2] += 4
    ldw r4, [p2] += 4
    ldw r4, [p2] += 4
    ldw r4, [p2] += 4
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 14: MOVAR to load, d = 1
    mfsr r10, cycle
    movar p3, r28
    ldw r4, [p3+0]
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 15: MFSR to ALU, d = 1
    mfsr r10, cycle
    mfsr r3, evec
    add r4, r3, r1
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 16: MAC to AMOVLO, d = 1
    aclr a3
    mfsr r10, cycle
    mac a3, r1, r2
    amovlo r4, a3
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 17: FIR bundles, two MACs and two post-modified loads a cycle
    aclr a4 || aclr a5
    movar p4, r27 || movar p5, r26
    mfsr r10, cycle
    mac a4, r1, r2 || mac a5, r1, r2 || ldd r6, [p4] += 16 || ldd r8, [p5] += 16
    mac a4, r1, r2 || mac a5, r1, r2 || ldd r6, [p4] += 16 || ldd r8, [p5] += 16
    mac a4, r1, r2 || mac a5, r1, r2 || ldd r6, [p4] += 16 || ldd r8, [p5] += 16
    mac a4, r1, r2 || mac a5, r1, r2 || ldd r6, [p4] += 16 || ldd r8, [p5] += 16
    mfsr r11, cycle
    sub r12, r11, r10
    amovlo r4, a5
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 18: ALU chain of eight
    addi r4, r0, 0
    mfsr r10, cycle
    addi r4, r4, 1
    addi r4, r4, 1
    addi r4, r4, 1
    addi r4, r4, 1
    addi r4, r4, 1
    addi r4, r4, 1
    addi r4, r4, 1
    addi r4, r4, 1
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4

    # 19: AEXT to ALU, d = 1
    mfsr r10, cycle
    aext r3, a0, 0
    add r4, r3, r1
    mfsr r11, cycle
    sub r12, r11, r10
    stw r12, [p0] += 4
    stw r4, [p0] += 4
pass_end:
    li r30, TB_DONE
    movar p7, r30
    stw r0, [p7+0]
halt:
    j halt

    .data
    .org 0x2000
    .word 0x11111111, 0x22222222, 0x33333333, 0x44444444
    .word 0x55555555, 0x66666666, 0x77777777, 0x88888888
    .word 0x99999999, 0xAAAAAAAA, 0xBBBBBBBB, 0xCCCCCCCC
    .word 0xDDDDDDDD, 0xEEEEEEEE, 0xFFFFFFFF, 0x12121212

# expect mem 0x1000 = 3
# expect mem 0x1004 = 18
# expect mem 0x1008 = 4
# expect mem 0x100C = 18
# expect mem 0x1010 = 5
# expect mem 0x1014 = 18
# expect mem 0x1018 = 5
# expect mem 0x101C = 18
# expect mem 0x1020 = 5
# expect mem 0x1024 = 0x11111114
# expect mem 0x1028 = 5
# expect mem 0x102C = 0x11111114
# expect mem 0x1030 = 5
# expect mem 0x1034 = 0x11111114
# expect mem 0x1038 = 6
# expect mem 0x103C = 0x11111114
# expect mem 0x1040 = 5
# expect mem 0x1044 = 60
# expect mem 0x1048 = 6
# expect mem 0x104C = 15
# expect mem 0x1050 = 6
# expect mem 0x1054 = 15
# expect mem 0x1058 = 6
# expect mem 0x105C = 15
# expect mem 0x1060 = 7
# expect mem 0x1064 = 15
# expect mem 0x1068 = 5
# expect mem 0x106C = 0x44444444
# expect mem 0x1070 = 3
# expect mem 0x1074 = 0x22222222
# expect mem 0x1078 = 7
# expect mem 0x107C = 3
# expect mem 0x1080 = 6
# expect mem 0x1084 = 15
# expect mem 0x1088 = 5
# expect mem 0x108C = 60
# expect mem 0x1090 = 9
# expect mem 0x1094 = 8
# expect mem 0x1098 = 5
# expect mem 0x109C = 63
# expect r6 = 0xDDDDDDDD
# expect r7 = 0xEEEEEEEE
# expect r8 = 0xFFFFFFFF
# expect r9 = 0x12121212
# expect a4 = 60
