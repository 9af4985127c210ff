# =============================================================================
# ctrl.s : branches, calls, zero-overhead loops and counters
# =============================================================================
    .include "common.inc"
    .text
    .org 0
start:
    li r1, 0x1000
    movar p0, r1
    addi r1, r0, 1
    addi r2, r0, 2
    addi r3, r0, -1
    addi r20, r0, 0

    # every condition taken
    beq r1, r1, b1
    ori r20, r20, 0x100
b1: bne r1, r2, b2
    ori r20, r20, 0x200
b2: blt r3, r1, b3
    ori r20, r20, 0x400
b3: bge r1, r3, b4
    ori r20, r20, 0x800
b4: bltu r1, r3, b5
    ori r20, r20, 0x1000
b5: bgeu r3, r1, b6
    ori r20, r20, 0x2000

    # every condition not taken
b6: beq r1, r2, bad
    ori r20, r20, 1
    bne r1, r1, bad
    ori r20, r20, 2
    blt r1, r3, bad
    ori r20, r20, 4
    bge r3, r1, bad
    ori r20, r20, 8
    bltu r3, r1, bad
    ori r20, r20, 0x10
    bgeu r1, r3, bad
    ori r20, r20, 0x20

    # calls and jumps
    call sub1
    addi r22, r21, 1
    li r5, sub2
    callr r5
ret2:
    addi r23, r24, 1
    li r5, sub3 + 2
    jr r5
    ori r20, r20, 0x4000
back3:
    j over
    ori r20, r20, 0x8000
over:

    # backward branch trained in the BTB, then mispredicted on exit
    addi r15, r0, 5
    addi r16, r0, 0
bl: addi r15, r15, -1
    addi r16, r16, 3
    bne r15, r0, bl

    # nested loops, outer count from a register
    addi r6, r0, 0
    addi r7, r0, 3
    loop 1, r7, outer_end
    loop 0, 4, inner_end
    addi r6, r6, 1
inner_end:
    addi r6, r6, 0x100
outer_end:
    mfsr r8, lc0
    mfsr r9, ls1
    mfsr r25, le1

    # a zero count skips the body
    loop 0, r0, zero_end
    ori r20, r20, 0x4001
zero_end:

    # loop registers written by MTSR, fetch restarts behind each write
    addi r11, r0, 0
    li r10, ml_start
    mtsr ls0, r10
    li r10, ml_end
    mtsr le0, r10
    addi r10, r0, 2
    mtsr lc0, r10 || stw r10, [p0+0]
ml_start:
    addi r11, r11, 1
ml_end:

    # counters
    addi r26, r0, 100
    mfsr r12, bundles
    mtsr macs, r26
    mac a0, r1, r1 || mac a1, r1, r1
    mac a0, r1, r1
    nop
    mfsr r13, bundles
    mfsr r14, macs
    sub r17, r13, r12
    j finish

bad:
    ori r20, r20, 0x4002
finish:
    li r30, TB_DONE
    movar p7, r30
    stw r0, [p7+0]
halt:
    j halt

sub1:
    addi r21, r0, 0x55
    jr r31
sub2:
    addi r24, r0, 7
    jr r31
sub3:
    j back3

# expect r20 = 0x3F
# expect r21 = 0x55
# expect r22 = 0x56
# expect r23 = 8
# expect r31 = ret2
# expect r16 = 15
# expect r15 = 0
# expect r6 = 0x30C
# expect r8 = 0
# expect r9 = outer_end - 12
# expect r25 = outer_end
# expect r11 = 2
# expect r14 = 103
# expect r17 = 5
# expect a0 = 2
# expect a1 = 1
# expect mem 0x1000 = 2
