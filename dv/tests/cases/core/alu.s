# =============================================================================
# alu.s : ALU, immediate and shift results
# =============================================================================
    .include "common.inc"
    .text
    .org 0
start:
    li r1, 0x12345678
    li r2, 0x0000FFFF
    addi r3, r0, -5
    add r4, r1, r2
    sub r5, r1, r2
    li r6, 0x7FFFFFFF
    li r8, 0x80000000
    adds r7, r6, r6
    subs r9, r8, r6 || and r10, r1, r2
    or r11, r1, r2 || xor r12, r1, r2
    andn r13, r1, r2 || addi r14, r0, 4
    sll r15, r1, r14 || srl r16, r8, r14
    sra r17, r8, r14 || slls r18, r1, r14
    min r19, r3, r1 || max r20, r3, r1
    minu r21, r3, r1 || maxu r22, r3, r1
    abs r23, r8 || negs r24, r8
    cls r25, r3 || slt r26, r3, r1
    sltu r27, r3, r1 || seq r28, r1, r1
    sne r29, r1, r1

    # immediates go to memory at 0x100
    li r30, 0x100
    movar p0, r30
    andi r4, r1, 0xF0F0 || ori r5, r1, 0x000F
    xori r6, r1, 0xFFFF || slti r31, r3, -4
    stw r4, [p0] += 4
    stw r5, [p0] += 4
    stw r6, [p0] += 4
    stw r31, [p0] += 4
    sltiu r4, r3, 3 || slli r5, r1, 8
    srli r6, r8, 31 || srai r31, r8, 31
    stw r4, [p0] += 4
    stw r5, [p0] += 4
    stw r6, [p0] += 4
    stw r31, [p0] += 4
    sllsi r4, r3, 31 || lui r5, 0xBEEF
    stw r4, [p0] += 4
    stw r5, [p0] += 4

    # same-bundle operand read: both syllables see the old r1 and r2
    add r1, r2, r2 || sub r2, r1, r1
    li r30, TB_DONE
    movar p7, r30
    stw r0, [p7+0]
halt:
    j halt

# expect r1 = 0x0001FFFE
# expect r2 = 0
# expect r3 = 0xFFFFFFFB
# expect r7 = 0x7FFFFFFF
# expect r9 = 0x80000000
# expect r10 = 0x00005678
# expect r11 = 0x1234FFFF
# expect r12 = 0x1234A987
# expect r13 = 0x12340000
# expect r14 = 4
# expect r15 = 0x23456780
# expect r16 = 0x08000000
# expect r17 = 0xF8000000
# expect r18 = 0x7FFFFFFF
# expect r19 = 0xFFFFFFFB
# expect r20 = 0x12345678
# expect r21 = 0x12345678
# expect r22 = 0xFFFFFFFB
# expect r23 = 0x7FFFFFFF
# expect r24 = 0x7FFFFFFF
# expect r25 = 28
# expect r26 = 1
# expect r27 = 0
# expect r28 = 1
# expect r29 = 0
# expect mem 0x100 = 0x00005070
# expect mem 0x104 = 0x1234567F
# expect mem 0x108 = 0x1234A987
# expect mem 0x10C = 1
# expect mem 0x110 = 0
# expect mem 0x114 = 0x34567800
# expect mem 0x118 = 1
# expect mem 0x11C = 0xFFFFFFFF
# expect mem 0x120 = 0x80000000
# expect mem 0x124 = 0xBEEF0000
# expect p0 = 0x128
