# =============================================================================
# loops.s : loop bodies with mispredicted branches and traps inside
# =============================================================================
# Branches inside the bodies alternate, so the BTB mispredicts both ways
# while an older loop-end bundle is still in flight. The trap handler returns
# to EPC + 4.
    .include "common.inc"
    .text
    .org 0
start:
    li r1, handler
    mtsr evec, r1

    # one-bundle body
    addi r1, r0, 0
    loop 0, 5, e1
    addi r1, r1, 1
e1:

    # two-bundle body
    addi r3, r0, 0
    loop 0, 7, e2
    addi r3, r3, 2
    addi r3, r3, 1
e2:

    # four-bundle body with a branch to the loop-end bundle
    addi r2, r0, 0
    addi r7, r0, 0
    loop 0, 8, e3
    andi r6, r2, 1
    beq r6, r0, c3
    addi r7, r7, 1
c3: addi r2, r2, 1
e3:

    # trap on every fourth pass
    addi r2, r0, 0
    addi r8, r0, 0
    loop 0, 6, e4
    andi r6, r2, 3
    bne r6, r0, d3
d2: trap 5
d3: addi r2, r2, 1
    addi r8, r8, 1
e4:

    # nested, the inner body branching on alternate passes
    addi r10, r0, 0
    addi r11, r0, 0
    loop 1, 3, o5
    loop 0, 4, i5
    andi r6, r10, 1
    bne r6, r0, s5
    addi r11, r11, 1
s5: addi r10, r10, 1
i5: addi r12, r12, 1
o5:
    mfsr r13, lc0
    mfsr r14, lc1

    li r30, TB_DONE
    movar p7, r30
    stw r0, [p7+0]
halt:
    j halt

handler:
    mfsr r20, epc
    addi r20, r20, 4
    addi r9, r9, 1
    jr r20

# expect exc trap at d2
# expect exc trap at d2
# expect r1 = 5
# expect r3 = 21
# expect r2 = 6
# expect r7 = 4
# expect r8 = 6
# expect r9 = 2
# expect r10 = 12
# expect r11 = 6
# expect r12 = 3
# expect r13 = 0
# expect r14 = 0
