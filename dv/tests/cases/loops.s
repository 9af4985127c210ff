// =============================================================================
// loops.s : zero-overhead loops, nesting, body lengths and branches inside
// =============================================================================
.include "rdn_test.inc"

.org 0
    li r1, handler
    mtsr evec, r1

// counts of zero, one and two, immediate and register
    loop 0, 0, c0_end
    addi r10, r10, 1
c0_end:
    loop 0, 1, c1_end
    addi r10, r10, 2
c1_end:
    addi r5, r0, 2
    loop 0, r5, c2_end
    addi r10, r10, 4
c2_end:
    loop 0, r0, c3_end
    addi r10, r10, 8
c3_end:

// one-bundle body, branch back to its own start on some passes
    addi r1, r0, 0
    loop 0, 6, l10_end
l10_body:
    addi r1, r1, 1 || andi r2, r1, 2 || bne r2, r0, l10_body
l10_end:

// two-bundle bodies, branch in each position
    addi r1, r0, 0
    loop 0, 5, l20_end
l20_body:
    addi r1, r1, 1 || andi r2, r1, 1 || beq r2, r0, l20_b1
l20_b1:
    add r3, r3, r1
l20_end:
    addi r1, r0, 0
    loop 0, 5, l21_end
l21_body:
    addi r1, r1, 1 || andi r2, r1, 1
    add r3, r3, r1 || bne r2, r0, l21_next
l21_next:
l21_end:
    addi r1, r0, 0
    loop 0, 5, l22_end
l22_body:
    addi r1, r1, 1 || andi r2, r1, 1
    add r3, r3, r1 || bne r2, r0, l22_body
l22_end:

// three-bundle bodies
    addi r1, r0, 0
    loop 0, 4, l30_end
l30_body:
    addi r1, r1, 1 || andi r2, r1, 1 || beq r2, r0, l30_b2
    addi r4, r4, 1
l30_b2:
    add r3, r3, r1
l30_end:
    addi r1, r0, 0
    loop 0, 4, l31_end
l31_body:
    addi r1, r1, 1 || andi r2, r1, 1
    addi r4, r4, 1 || bne r2, r0, l31_b2
l31_b2:
    add r3, r3, r1
l31_end:
    addi r1, r0, 0 || addi r9, r0, 3
    loop 0, 6, l32_end
l32_body:
    addi r1, r1, 1
    addi r4, r4, 1
    add r3, r3, r1 || beq r1, r9, l32_end
l32_end:
    addi r11, r0, 1

// four-bundle bodies, branch in each position
    addi r1, r0, 0
    loop 0, 4, l40_end
l40_body:
    addi r1, r1, 1 || andi r2, r1, 1 || bne r2, r0, l40_b2
    addi r4, r4, 1
l40_b2:
    addi r5, r5, 1
    add r3, r3, r1
l40_end:
    addi r1, r0, 0
    loop 0, 4, l41_end
l41_body:
    addi r1, r1, 1 || andi r2, r1, 1
    addi r4, r4, 1 || beq r2, r0, l41_b3
    addi r5, r5, 1
l41_b3:
    add r3, r3, r1
l41_end:
    addi r1, r0, 0
    loop 0, 4, l42_end
l42_body:
    addi r1, r1, 1 || andi r2, r1, 1
    addi r4, r4, 1
    addi r5, r5, 1 || bne r2, r0, l42_body
    add r3, r3, r1
l42_end:
    addi r1, r0, 0
    loop 0, 4, l43_end
l43_body:
    addi r1, r1, 1 || andi r2, r1, 1
    addi r4, r4, 1
    addi r5, r5, 1
    add r3, r3, r1 || beq r2, r0, l43_b1
l43_end:
    j l43_done
l43_b1:
    j l43_body + 4
l43_done:

// nested loops, inner bodies of one to four bundles
    loop 1, 3, n1_end
    loop 0, 4, n1_inner
    addi r6, r6, 1
n1_inner:
    addi r7, r7, 1
n1_end:
    loop 1, 2, n2_end
    addi r8, r8, 1
    loop 0, 3, n2_inner
    addi r6, r6, 1
    add r7, r7, r6
n2_inner:
    addi r8, r8, 1
n2_end:
    loop 1, 2, n3_end
    loop 0, 2, n3_inner
    addi r6, r6, 1
    addi r7, r7, 1 || bne r6, r0, n3_skip
    addi r7, r7, 100
n3_skip:
n3_inner:
    addi r8, r8, 1
n3_end:
    loop 1, 2, n4_end
    loop 0, 3, n4_inner
    addi r6, r6, 1
    addi r7, r7, 2
    addi r8, r8, 3
    addi r9, r9, 4
n4_inner:
    addi r8, r8, 1
n4_end:

// inner loop ending on the outer loop's last bundle
    loop 1, 3, e_end
    addi r12, r12, 1
    loop 0, 2, e_inner
    addi r13, r13, 1
e_inner:
    addi r14, r14, 1
e_end:

// loop registers read and written from the body
    loop 0, 10, s_end
    mfsr r15, lc0 || addi r16, r0, 10
    bne r15, r16, s_skip
    addi r16, r0, 3
    mtsr lc0, r16
s_skip:
    addi r30, r30, 1
s_end:
    mfsr r17, lc0 || addi r18, r0, 1

// exception in the middle of a body resumes in the same pass
    loop 0, 3, x_end
    addi r19, r19, 1
    li r25, x_after
    trap 0x42
x_after:
    addi r23, r23, 1
x_end:
    mfsr r27, lc0

// loop end reached through a call and return
    loop 0, 3, r_end
    addi r28, r28, 1
    call leaf
r_end:
    trap TEST_PASS

leaf:
    addi r29, r29, 1
    jr r31

.include "rdn_handler.inc"
