# =============================================================================
# div.s : divide and square root through the divider port
# =============================================================================
    .include "common.inc"
    .text
    .org 0
start:
    li r1, handler
    mtsr evec, r1
    li r1, 0x3000
    movar p0, r1
    addi r1, r0, 100
    addi r2, r0, 7
    addi r3, r0, -100
    addi r4, r0, 0
    li r5, 0x80000000
    addi r6, r0, -1

    # results, with zero divisors and the most negative dividend
    div r10, r1, r2
    rem r11, r1, r2
    div r12, r3, r2
    rem r13, r3, r2
    divu r14, r3, r2
    remu r15, r3, r2
    div r16, r1, r4
    rem r17, r1, r4
    div r18, r5, r6
    rem r19, r5, r6
    sqrt r20, r1
    sqrt r21, r2
    divu r22, r1, r4
    remu r23, r1, r4

    # a reader and a writer of the destination wait for the divide
    div r24, r1, r2
    add r24, r24, r1
    div r25, r1, r2
    addi r25, r0, 5

    # a faulting bundle kills its divide
    addi r27, r0, 0
    li r29, n1
f1: ldw r26, [p0+2] || div r27, r1, r2
n1:

    # a committed divide finishes across a trap
    li r29, n2
    div r28, r1, r2
t1: trap 7
n2:

    # latency from issue to a dependent issue, measured from the L1
    loop 0, 2, lat_end
    mfsr r8, cycle
    div r9, r1, r2
    add r7, r9, r0
    mfsr r26, cycle
lat_end:
    sub r26, r26, r8
    sltiu r26, r26, 23

    li r30, TB_DONE
    movar p7, r30
    stw r0, [p7+0]
halt:
    j halt

handler:
    jr r29

# expect exc misalign at f1
# expect exc trap at t1
# expect r10 = 14
# expect r11 = 2
# expect r12 = 0xFFFFFFF2
# expect r13 = 0xFFFFFFFE
# expect r14 = 0x24924916
# expect r15 = 2
# expect r16 = 0xFFFFFFFF
# expect r17 = 100
# expect r18 = 0x80000000
# expect r19 = 0
# expect r20 = 0xA0000
# expect r21 = 0x2A54F
# expect r22 = 0xFFFFFFFF
# expect r23 = 100
# expect r24 = 114
# expect r25 = 5
# expect r27 = 0
# expect r28 = 14
# expect r7 = 14
# expect r26 = 1
